// Memory build top-level testbench

module cld_top_tb;
  import cld_pkg::*;
  import cld_tb_pkg::*;

`ifdef CLD_SMALL
  localparam cld_cfg_t CFG = CldSmallCfg;
`else
  localparam cld_cfg_t CFG = CldDefaultCfg;
`endif

  localparam int NumTiles = num_tiles(CFG);
  localparam int NumAxiPorts = num_axi_ports_total(CFG);
  localparam int NumNodes = num_nodes(CFG);
  localparam int NumRegions = CFG.num_regions;
  localparam logic [ApbAddrWidth-1:0] RegId = 24'h00_0000;
  localparam logic [ApbAddrWidth-1:0] RegConfig = 24'h00_0004;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 24'h00_0008;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 24'h00_000c;
  localparam logic [ApbAddrWidth-1:0] RegPatience = 24'h00_0010;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 24'h00_0014;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 24'h00_0018;
  localparam logic [ApbAddrWidth-1:0] RegRouteErr = 24'h00_001c;
  localparam logic [ApbAddrWidth-1:0] RegUnroute = 24'h00_0020;
  localparam logic [AddrWidth-1:0] UnmappedBase = 32'h2000_0000;
  localparam int StallLimit = 20000;

  logic clk_noc;
  logic clk_tile;
  logic rst_noc_n;
  logic [NumTiles-1:0] rst_tile_n;
  cld_tile_req_t [NumTiles-1:0] tile_req;
  cld_tile_rsp_t [NumTiles-1:0] tile_rsp;
  cld_region_req_t [NumAxiPorts-1:0] region_req;
  cld_region_rsp_t [NumAxiPorts-1:0] region_rsp;
  cld_apb_req_t apb_req;
  cld_apb_rsp_t apb_rsp;
  logic irq;

  typedef int int_queue_t[$];

  string test_name;
  int unsigned seed;
  longint max_cycles;
  longint noc_cycle;
  longint tile_cycle;
  longint last_progress_cycle;
  int last_progress_count;

  virtual cld_tile_if tile_vif[NumTiles];
  virtual cld_region_if region_vif[NumAxiPorts];
  cld_tile_master masters[NumTiles];
  cld_region_slave slaves[NumAxiPorts];
  cld_apb_master apb;

  // Clocks at 480 MHz and 600 MHz
  initial begin
    clk_noc = 1'b0;
    forever begin
      #1042 clk_noc = 1'b1;
      #1041 clk_noc = 1'b0;
    end
  end

  initial begin
    clk_tile = 1'b0;
    #377;
    forever begin
      #834 clk_tile = 1'b1;
      #833 clk_tile = 1'b0;
    end
  end

  cld_noc_mem #(
      .CFG(CFG)
  ) dut (
      .clk_noc(clk_noc),
      .rst_noc_n(rst_noc_n),
      .clk_tile(clk_tile),
      .rst_tile_n(rst_tile_n),
      .tile_req_i(tile_req),
      .tile_rsp_o(tile_rsp),
      .region_req_o(region_req),
      .region_rsp_i(region_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq)
  );

  // Port bundles for the bus-functional models
  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    cld_tile_if port_if (
        .clk  (clk_tile),
        .rst_n(rst_tile_n[t])
    );
    assign tile_req[t] = port_if.req;
    assign port_if.rsp = tile_rsp[t];
    initial tile_vif[t] = port_if;
  end

  for (genvar p = 0; p < NumAxiPorts; p++) begin : g_region
    cld_region_if port_if (
        .clk  (clk_noc),
        .rst_n(rst_noc_n)
    );
    assign port_if.req = region_req[p];
    assign region_rsp[p] = port_if.rsp;
    initial region_vif[p] = port_if;
  end

  cld_apb_if apb_if (
      .clk  (clk_noc),
      .rst_n(rst_noc_n)
  );
  assign apb_req = apb_if.req;
  assign apb_if.rsp = apb_rsp;

  // Count the flits on the mesh edges
  bind cld_mesh cld_flight_monitor #(
      .CFG(CFG)
  ) u_flight_monitor (
      .clk_i(clk_i),
      .local_in_flit_i(local_in_flit_i),
      .local_out_flit_o(local_out_flit_o),
      .ap_in_flit_i(ap_in_flit_i),
      .ap_out_flit_o(ap_out_flit_o)
  );

  // Stop a stalled or overlong run
  always @(posedge clk_tile) tile_cycle++;

  always @(posedge clk_noc) begin
    int count;
    int live;
    noc_cycle++;
    if (masters[0] != null) begin
      count = 0;
      live  = 0;
      for (int t = 0; t < NumTiles; t++) begin
        count += masters[t].reads_done + masters[t].writes_done;
        live += masters[t].outstanding();
      end
      if (count != last_progress_count || live == 0) begin
        last_progress_count = count;
        last_progress_cycle = noc_cycle;
      end
      if (noc_cycle - last_progress_cycle > StallLimit) begin
        $display("[%0t] watchdog: %0d bursts outstanding and none finished for %0d cycles", $time,
                 live, StallLimit);
        dump_outstanding();
        finish_test();
      end
    end
    if (noc_cycle > max_cycles) begin
      $display("[%0t] watchdog: cycle limit %0d reached", $time, max_cycles);
      report_error("watchdog", "cycle limit");
      finish_test();
    end
    if (noc_cycle % 20000 == 0) begin
      $display("[%0t] cycle %0d: %0d bursts done, %0d errors", $time, noc_cycle,
               last_progress_count, total_errors);
    end
  end

  function automatic void dump_outstanding();
    int shown;
    shown = 0;
    for (int t = 0; t < NumTiles; t++) begin
      foreach (masters[t].live[i]) begin
        if (shown < 10) begin
          $display("  %s: %s accepted %0b beats %0d, W beat %0d", masters[t].name,
                   masters[t].live[i].describe(), masters[t].live[i].accepted,
                   masters[t].live[i].beats_got, masters[t].w_beat);
        end
        shown++;
      end
    end
    for (int p = 0; p < NumAxiPorts; p++) begin
      $display("  %s: %0d reads, %0d writes, %0d owed", slaves[p].name, slaves[p].reads_seen,
               slaves[p].writes_seen, slaves[p].owed());
    end
    report_error("watchdog", $sformatf("stall with %0d bursts outstanding", shown));
  endfunction

  task automatic finish_test();
    if (total_errors == 0) begin
      $display("PASS %s (%0d network cycles)", test_name, noc_cycle);
      cld_coverage_save();
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, total_errors);
      $fatal(1, "test failed");
    end
  endtask

  function automatic void step(string message);
    $display("[%0t] %s: %s", $time, test_name, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Topology helpers

  `include "cld_model_dpi.svh"

  // Keep the tests and their helpers in a class, so that each task is
  // compiled once instead of at every call
  class cld_top_tests;

    // Look the topology up in tables filled once at the start, because every call
    // of a configuration function with a variable argument is compiled in full
    bit node_is_live[MaxNodes];
    int node_tile_of[MaxNodes];
    int tile_node_of[MaxNodes];
    int region_aps[MaxRegions];
    int ap_node_of[MaxRegions][MaxApsPerRegion];
    int ap_dir_of[MaxRegions][MaxApsPerRegion];
    int ap_port_of[MaxRegions][MaxApsPerRegion];

    function automatic void fill_topology();
      for (int n = 0; n < NumNodes; n++) begin
        node_is_live[n] = node_live(CFG, n);
        node_tile_of[n] = node_tile(CFG, n);
      end
      for (int t = 0; t < NumTiles; t++) tile_node_of[t] = tile_node(CFG, t);
      for (int r = 0; r < NumRegions; r++) begin
        region_aps[r] = num_aps(CFG, r);
        for (int ap = 0; ap < region_aps[r]; ap++) begin
          ap_node_of[r][ap] = ap_node(CFG, r, ap);
          ap_dir_of[r][ap]  = ap_dir(CFG, r, ap);
          ap_port_of[r][ap] = axi_port_base(CFG, r) + ap_axi_port(CFG, r, ap);
        end
      end
    endfunction

    function automatic logic [ApbAddrWidth-1:0] node_reg(int node, logic [CfgOffsetWidth-1:0] offset);
      return 24'h10_0000 | (ApbAddrWidth'(node) << 12) | ApbAddrWidth'(offset);
    endfunction

    function automatic int port_of_region(int region, int ap);
      return ap_port_of[region][ap];
    endfunction

    function automatic int region_of_port(int port);
      int found;
      found = 0;
      for (int r = 0; r < NumRegions; r++) if (port >= axi_port_base(CFG, r)) found = r;
      return found;
    endfunction

    function automatic logic [AddrWidth-1:0] region_base(int region);
      return CFG.regions[region].addr_base;
    endfunction

    // Address in region r whose bits [9:7] select access-point table entry e
    function automatic logic [AddrWidth-1:0] ap_address(int region, int entry, int tile, int index);
      return region_base(region) + AddrWidth'(tile) * 32'h1_0000 + AddrWidth'(index) * 32'h400 +
          AddrWidth'(entry) * 32'h80;
    endfunction

    // ---------------------------------------------------------------------------
    // Escape-only default tables from the reference model

    logic [RegWidth-1:0] table_entry[MaxNodes][MaxNodes];

    function automatic void build_tables();
      if (cld_model_from_cfg(CFG) != 0) report_error("model", "topology rejected");
      if (cld_model_graph_all_to_all() <= 0) report_error("model", "no all-to-all graph");
      if (cld_model_build(0) != 0) report_error("model", "table build failed");
      if (cld_model_check() != 0) report_error("model", "table check failed");
      for (int n = 0; n < NumNodes; n++) begin
        for (int d = 0; d < NumNodes; d++) begin
          table_entry[n][d] = node_is_live[n] ? RegWidth'(cld_model_table_entry(n, d)) : '0;
        end
      end
    endfunction

    // Mark the entries on the escape route of one class from src to dst
    bit table_needed[MaxNodes][MaxNodes];
    bit class_needed[NumClasses][MaxNodes][MaxNodes];
    int active_tiles[$];

    // Entry that load_tables writes, valid only for the classes whose route
    // the test walked through it. The two classes can leave a router on
    // different escape ports, so a class whose route was not walked may find
    // no entry further on.
    function automatic logic [RegWidth-1:0] loaded_value(int node, int dest);
      cld_table_entry_t entry;
      if (!table_needed[node][dest]) return '0;
      entry = cld_table_entry_t'(table_entry[node][dest][TableEntryWidth-1:0]);
      entry.req_valid &= class_needed[0][node][dest];
      entry.rsp_valid &= class_needed[1][node][dest];
      return RegWidth'(entry);
    endfunction

    function automatic void need_route(int src, int dst, int cls);
      int length;
      int node;
      length = cld_model_route_length(src, dst, cls);
      for (int hop = 0; hop <= length; hop++) begin
        node = cld_model_route_node(src, dst, hop, cls);
        table_needed[node][dst] = 1'b1;
        class_needed[cls][node][dst] = 1'b1;
      end
    endfunction

    function automatic void need_tile(int tile, int region, int only_ap = -1);
      int node;
      int access_node;
      if (active_tiles.size() == 0 || active_tiles[$] != tile) active_tiles.push_back(tile);
      node = tile_node_of[tile];
      for (int ap = 0; ap < region_aps[region]; ap++) begin
        if (only_ap >= 0 && ap != only_ap) continue;
        access_node = ap_node_of[region][ap];
        need_route(node, access_node, 0);
        need_route(access_node, node, 1);
      end
    endfunction

    // Loading all 3,136 entries of the 8x8 mesh takes too long in simulation, so
    // the default build loads only the routes its test uses.
    function automatic void plan_routes();
      int south_tile;
      int north_tile;
      int_queue_t corners;
  `ifdef CLD_SMALL
      for (int t = 0; t < NumTiles; t++) need_tile(t, 0);
  `else
      case (test_name)
        "west_around": begin
          south_tile = node_tile_of[ap_node_of[1][0]];
          north_tile = node_tile_of[ap_node_of[1][region_aps[1] - 1]];
          need_tile(south_tile, 1);
          need_tile(north_tile, 1);
        end
        "bandwidth":
        need_tile(node_tile_of[3 * CFG.mesh_x + 6], 0, ap_index_at(0, 3 * CFG.mesh_x + 2));
        "ap_spread": begin
          need_tile(0, 0);
          need_tile(0, 1);
          need_tile(1, 0);
          need_tile(1, 1);
        end
        "cfg_nodes", "cfg_reports": ;
        "tile_reset_drain": begin
          need_tile(9, 1);
          need_tile(10, 1);
        end
        "cfg_drain", "cfg_reset_access": begin
          corners = corner_nodes();
          foreach (corners[i]) begin
            for (int r = 0; r < NumRegions; r++) need_tile(node_tile_of[corners[i]], r);
          end
        end
        default: begin
          for (int t = 0; t < NumTiles; t++) begin
            for (int r = 0; r < NumRegions; r++) need_tile(t, r, smoke_ap(r, t));
          end
        end
      endcase
  `endif
    endfunction

    // Live nodes at the corners of the mesh, the farthest from the configuration block
    function automatic int_queue_t corner_nodes();
      int_queue_t nodes;
      int corner;
      for (int i = 0; i < 4; i++) begin
        corner = ((i / 2) * (CFG.mesh_y - 1)) * CFG.mesh_x + (i % 2) * (CFG.mesh_x - 1);
        if (node_is_live[corner]) nodes.push_back(corner);
      end
      return nodes;
    endfunction

    // Access point that the reset access-point table gives the smoke burst of a tile
    function automatic int smoke_ap(int region, int tile);
      return (tile % 8) % region_aps[region];
    endfunction

    function automatic int ap_index_at(int region, int node);
      int found;
      found = -1;
      for (int k = 0; k < region_aps[region]; k++) if (ap_node_of[region][k] == node) found = k;
      return found;
    endfunction

    // ---------------------------------------------------------------------------
    // Register access

    task automatic reg_write(logic [ApbAddrWidth-1:0] addr, logic [RegWidth-1:0] data,
                             bit expect_err = 1'b0);
      bit err;
      apb.write(addr, data, err);
      if (err != expect_err) begin
        report_error("apb", $sformatf(
                     "write %06h = %08h: PSLVERR %0b, expected %0b", addr, data, err, expect_err));
      end
    endtask

    task automatic reg_read(logic [ApbAddrWidth-1:0] addr, output logic [RegWidth-1:0] data,
                            input bit expect_err = 1'b0);
      bit err;
      apb.read(addr, data, err);
      if (err != expect_err) begin
        report_error("apb", $sformatf("read %06h: PSLVERR %0b, expected %0b", addr, err, expect_err));
      end
    endtask

    task automatic reg_check(logic [ApbAddrWidth-1:0] addr, logic [RegWidth-1:0] expected,
                             logic [RegWidth-1:0] mask = '1);
      logic [RegWidth-1:0] data;
      reg_read(addr, data);
      if ((data & mask) != (expected & mask)) begin
        report_error("apb", $sformatf(
                     "read %06h = %08h, expected %08h", addr, data & mask, expected & mask));
      end
    endtask

    task automatic wait_drained(int limit = 2000);
      logic [RegWidth-1:0] data;
      for (int i = 0; i < limit; i++) begin
        reg_read(RegStatus, data);
        if (data[0]) return;
      end
      report_error("apb", "STATUS.DRAINED never read 1");
    endtask

    task automatic drain();
      reg_write(RegCtrl, 32'h1);
      wait_drained();
    endtask

    task automatic resume();
      reg_write(RegCtrl, 32'h0);
    endtask

    // Write every valid routing entry; the network must already be drained
    task automatic load_tables();
      step("loading escape-only tables");
      for (int n = 0; n < NumNodes; n++) begin
        if (!node_is_live[n]) continue;
        for (int d = 0; d < NumNodes; d++) begin
          cld_mem_set_route(n, d, int'(loaded_value(n, d) & 32'h1));
          if (loaded_value(n, d) == 0) continue;
          reg_write(node_reg(n, OffsetTable + 12'(4 * d)), loaded_value(n, d));
        end
      end
    endtask

    task automatic bring_up();
      drain();
      load_tables();
      resume();
      step("tables loaded, drain cleared");
    endtask

    // ---------------------------------------------------------------------------
    // Stimulus helpers

    function automatic void model_setup();
      cld_mem_reset();
      for (int r = 0; r < NumRegions; r++) begin
        cld_mem_add_region(r, CFG.regions[r].addr_base, CFG.regions[r].addr_mask, region_aps[r]);
        for (int ap = 0; ap < region_aps[r]; ap++) cld_mem_set_ap_node(r, ap, ap_node_of[r][ap]);
      end
    endfunction

    function automatic void model_ap_tables_reset();
      for (int r = 0; r < NumRegions; r++) begin
        cld_mem_add_region(r, CFG.regions[r].addr_base, CFG.regions[r].addr_mask, region_aps[r]);
      end
    endfunction

    function automatic void set_tile_delays(int gap_pct, int stall_pct);
      for (int t = 0; t < NumTiles; t++) masters[t].set_delays(gap_pct, stall_pct);
    endfunction

    function automatic void set_region_timing(int latency, int jitter, int stall_pct, bit shuffle);
      for (int p = 0; p < NumAxiPorts; p++) begin
        slaves[p].latency = latency;
        slaves[p].jitter  = jitter;
        slaves[p].set_stalls(stall_pct);
        slaves[p].shuffle = shuffle;
      end
    endfunction

    function automatic int region_requests();
      int count;
      count = 0;
      for (int p = 0; p < NumAxiPorts; p++) count += slaves[p].reads_seen + slaves[p].writes_seen;
      return count;
    endfunction

    function automatic int region_owed();
      int count;
      count = 0;
      for (int p = 0; p < NumAxiPorts; p++) count += slaves[p].owed();
      return count;
    endfunction

    task automatic wait_all_idle();
      for (int t = 0; t < NumTiles; t++) masters[t].wait_idle();
    endtask

    task automatic issue_clear(cld_tile_master master, cld_burst b);
      while (master.conflicts(b)) @(posedge clk_tile);
      master.issue(b);
    endtask

    // Random traffic on every tile, each in its own 16 KiB slice of a region
    task automatic random_all(int count, int max_live, int error_pct);
      int finished;
      finished = 0;
      for (int t = 0; t < NumTiles; t++) begin
        automatic int tile = t;
        fork
          begin
            masters[tile].random_traffic(count, region_base(tile % NumRegions
                                         ) + 32'(tile) * 32'h1_0000, 32'h4000, max_live, error_pct);
            finished++;
          end
        join_none
      end
      while (finished < NumTiles) @(posedge clk_noc);
      wait_all_idle();
    endtask

    // ---------------------------------------------------------------------------
    // Tests

    task automatic test_registers();
      logic [RegWidth-1:0] data;
      int node;
      int dead;
      step("global registers");
      reg_check(RegId, 32'hca1d_0100);
      reg_check(RegConfig, {10'd0, 6'(NumTiles), 5'd0, 3'(NumRegions), 4'(CFG.mesh_y), 4'(CFG.mesh_x)
                });
      reg_check(RegCtrl, 32'h1, 32'h1);
      reg_check(RegPatience, 32'(CfgPatienceReset), 32'hff);
      reg_check(RegIrqEnable, 32'h0, 32'h7);
      reg_write(RegPatience, 32'h9);
      reg_check(RegPatience, 32'h9, 32'hff);
      reg_write(RegPatience, 32'(CfgPatienceReset));

      step("node registers and their reset values");
      node = tile_node_of[0];
      reg_check(node_reg(node, OffsetNiCtrl), 32'hf0, 32'hff);
      reg_check(node_reg(node, OffsetNiBucketRate), 32'd13, 32'hff);
      reg_check(node_reg(node, OffsetNiBucketDepth), 32'd4, 32'hf);
      reg_check(node_reg(node, OffsetNiLatThreshold), 32'hffff, 32'hffff);
      for (int r = 0; r < NumRegions; r++) begin
        for (int e = 0; e < 8; e++) begin
          reg_check(node_reg(node, OffsetApTable + 12'(32 * r + 4 * e)), 32'(e % region_aps[r]),
                    32'hf);
        end
      end
      reg_check(node_reg(node, OffsetTable), 32'h0, 32'hfff);

      step("undecoded addresses answer PSLVERR and read 0");
      reg_read(24'h20_0000, data, 1'b1);
      if (data != 0) report_error("apb", "undecoded space read non-zero");
      reg_read(node_reg(node, 12'h200), data, 1'b1);
      dead = -1;
      for (int n = 0; n < NumNodes; n++) if (!node_is_live[n]) dead = n;
      reg_read(node_reg(dead, OffsetTable), data, 1'b1);
      reg_read(24'h00_0040, data, 1'b1);

      step("table writes refused unless drained");
      drain();
      reg_write(RegCtrl, 32'h0);
      reg_write(node_reg(node, OffsetTable + 4), 32'h013, 1'b1);
      reg_check(node_reg(node, OffsetTable + 4), 32'h0, 32'hfff);
      reg_write(node_reg(node, OffsetApTable), 32'h1, 1'b1);
      reg_check(node_reg(node, OffsetApTable), 32'h0, 32'hf);
      drain();
      reg_write(node_reg(node, OffsetTable + 4), 32'h013);
      reg_check(node_reg(node, OffsetTable + 4), 32'h013, 32'hfff);
      reg_write(node_reg(node, OffsetTable + 4), 32'h0);

      step("access-point entries at or above the count are refused");
      reg_write(node_reg(node, OffsetApTable + 4), 32'(region_aps[0]), 1'b1);
      reg_check(node_reg(node, OffsetApTable + 4), 32'(1 % region_aps[0]), 32'hf);
      reg_write(node_reg(node, OffsetApTable + 4), 32'(region_aps[0] - 1));
      reg_check(node_reg(node, OffsetApTable + 4), 32'(region_aps[0] - 1), 32'hf);
      reg_write(node_reg(node, OffsetApTable + 4), 32'(1 % region_aps[0]));

      step("access-point tables past the last region answer PSLVERR and read 0");
      // The network is still drained from the steps above, so the writes reach the node
      for (int r = NumRegions; r < MaxRegions; r++) begin
        for (int e = 0; e < 8; e++) begin
          reg_read(node_reg(node, OffsetApTable + 12'(32 * r + 4 * e)), data, 1'b1);
          if (data != 0) report_error("apb", $sformatf("AP_TABLE[%0d][%0d] read %08h", r, e, data));
        end
        reg_write(node_reg(node, OffsetApTable + 12'(32 * r)), 32'h1, 1'b1);
        reg_read(node_reg(node, OffsetApTable + 12'(32 * r)), data, 1'b1);
        if (data != 0) report_error("apb", $sformatf("AP_TABLE[%0d][0] read %08h after write", r, data));
      end
      resume();
    endtask

    // Reduce a count into the ID range before the size cast, because Verilator
    // 5.052 passed 4'(16) into the burst constructor as 16, past the ID queues
    function automatic logic [TileIdWidth-1:0] tile_id(int value);
      return TileIdWidth'(value % NumIds);
    endfunction

    // Let every active tile issue its planned bursts at once and wait for all of them
    task automatic issue_plans(int max_live);
      int finished;
      finished = 0;
      foreach (active_tiles[i]) begin
        automatic int tile = active_tiles[i];
        fork
          begin
            masters[tile].issue_planned(max_live);
            finished++;
          end
        join_none
      end
      while (finished < active_tiles.size()) @(posedge clk_noc);
      wait_all_idle();
    endtask

    // Write then read back one burst per tile and region, every tile at once
    task automatic test_smoke();
      cld_burst b;
      step($sformatf("one write and read-back per region on %0d tiles", active_tiles.size()));
      foreach (active_tiles[i]) begin
        int t;
        t = active_tiles[i];
        for (int r = 0; r < NumRegions; r++) begin
          b = new(1'b1, tile_id(t), ap_address(r, t % 8, t, 0), 7, 4, BurstIncr);
          b.fill(masters[t].rng, 1'b1);
          masters[t].planned.push_back(b);
          b = new(1'b0, tile_id(t + 1), ap_address(r, t % 8, t, 0), 7, 4, BurstIncr);
          masters[t].planned.push_back(b);
        end
      end
      issue_plans(8);
      step($sformatf("%0d bursts done", 2 * NumRegions * active_tiles.size()));
    endtask

    // Every burst type and size, every FIXED and WRAP length, and a spread of INCR lengths
    typedef struct {
      int size;
      int len;
      logic [1:0] burst;
      int offset;
    } sweep_item_t;

    sweep_item_t sweep[$];

    function automatic void plan_sweep();
      int incr_lengths[$];
      incr_lengths = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 31, 63, 127, 255};
      for (int size = 0; size <= 4; size++) begin
        for (int len = 0; len < 16; len++)
        sweep.push_back('{size, len, BurstFixed, len % (1 << size)});
        for (int shift = 1; shift <= 4; shift++) begin
          sweep.push_back('{size, (1 << shift) - 1, BurstWrap, 1 << size});
          if (shift > 1)
            sweep.push_back('{size, (1 << shift) - 1, BurstWrap, ((1 << shift) - 1) << size});
        end
        foreach (incr_lengths[i]) begin
          if ((incr_lengths[i] + 1) << size > 4096 - 64)
            sweep.push_back('{size, incr_lengths[i], BurstIncr, 0});
          else sweep.push_back('{size, incr_lengths[i], BurstIncr, (7 * i) % 64});
        end
      end
    endfunction

    // Plan a write and a read-back of each sweep item, spread over the tiles
    task automatic test_bursts();
      cld_burst b;
      logic [AddrWidth-1:0] addr;
      int tile;
      plan_sweep();
      step($sformatf("sweep of %0d burst shapes over %0d tiles", sweep.size(), NumTiles));
      foreach (sweep[i]) begin
        tile = i % NumTiles;
        addr = region_base(0) + 32'h0010_0000 + 32'(i) * 32'h1000 + 32'(sweep[i].offset);
        b = new(1'b1, tile_id(i), addr, sweep[i].len, sweep[i].size, sweep[i].burst);
        b.fill(masters[tile].rng, 1'b0);
        masters[tile].planned.push_back(b);
        b = new(1'b0, tile_id(i + 1), addr, sweep[i].len, sweep[i].size, sweep[i].burst);
        masters[tile].planned.push_back(b);
      end

      // Add a whole 4 KiB write and read on tile 0
      addr = region_base(0) + 32'h0030_0000;
      b = new(1'b1, 4'd3, addr, 255, 4, BurstIncr);
      b.fill(masters[0].rng, 1'b1);
      masters[0].planned.push_back(b);
      b = new(1'b0, 4'd3, addr, 255, 4, BurstIncr);
      masters[0].planned.push_back(b);

      issue_plans(8);
      step($sformatf("%0d sweep bursts done", 2 * sweep.size() + 2));
    endtask

    // Same-ID reads to a slow and a fast access point come back in issue order
    task automatic test_reverse_order();
      cld_burst slow;
      cld_burst fast;
      int slow_ap;
      int fast_ap;
      int slow_port;
      int fast_port;
      slow_ap   = 0;
      fast_ap   = region_aps[0] - 1;
      slow_port = port_of_region(0, slow_ap);
      fast_port = port_of_region(0, fast_ap);
      if (slow_port == fast_port) report_error("test", "access points share a port");
      slaves[slow_port].latency = 300;
      slaves[fast_port].latency = 1;
      for (int round = 0; round < 4; round++) begin
        step($sformatf("round %0d: slow port %0d, fast port %0d", round, slow_port, fast_port));
        slaves[slow_port].completed_reads.delete();
        slaves[fast_port].completed_reads.delete();
        slow = new(1'b0, 4'd5, ap_address(0, slow_ap, 0, round), (round == 0) ? 0 : 7, 4, BurstIncr);
        fast = new(1'b0, 4'd5, ap_address(0, fast_ap, 0, round), 7, 4, BurstIncr);
        masters[0].issue(slow);
        masters[0].issue(fast);
        masters[0].wait_done(fast);
        if (!slow.done) report_error("test", "later same-ID read finished first");
        if (slaves[slow_port].completed_reads.size() == 0 || slaves[fast_port].completed_reads.size() == 0) begin
          report_error("test", "reads did not reach both access points");
        end
        masters[0].wait_idle();
      end

      // Two-block burst across both access points in one request
      step("one burst spanning the slow and the fast access point");
      for (int e = 0; e < 8; e++) begin
        if (port_of_region(
                0, e % region_aps[0]
            ) == slow_port && port_of_region(
                0, (e + 1) % region_aps[0]
            ) == fast_port) begin
          slow = new(1'b0, 4'd6, ap_address(0, e, 0, 7), 15, 4, BurstIncr);
          fast = new(1'b0, 4'd6, ap_address(0, fast_ap, 0, 8), 3, 4, BurstIncr);
          masters[0].issue(slow);
          masters[0].issue(fast);
          masters[0].wait_idle();
          break;
        end
      end
      set_region_timing(2, 0, 0, 1'b0);
    endtask

    // Locally answered errors, region errors and exclusives
    task automatic test_errors();
      cld_burst b;
      cld_burst check;
      logic [RegWidth-1:0] data;
      logic [AddrWidth-1:0] addr;
      int node;
      int dest;
      int ap;
      node = tile_node_of[0];

      step("DECERR outside every window");
      masters[0].read(4'd1, UnmappedBase + 32'h100, 3, 4, BurstIncr, b);
      masters[0].write(4'd1, UnmappedBase + 32'h200, 3, 4, BurstIncr, b);

      step("SLVERR for bursts AXI4 forbids");
      masters[0].read(4'd2, ap_address(0, 0, 0, 1), 2, 4, BurstWrap, b);
      masters[0].write(4'd2, ap_address(0, 0, 0, 1), 4, 2, BurstWrap, b);
      masters[0].read(4'd2, ap_address(0, 0, 0, 1) + 4, 3, 4, BurstWrap, b);
      masters[0].write(4'd2, ap_address(0, 0, 0, 1) + 2, 7, 2, BurstWrap, b);
      masters[0].read(4'd2, ap_address(0, 0, 0, 1), 1, 5, BurstIncr, b);
      masters[0].write(4'd2, ap_address(0, 0, 0, 1), 1, 5, BurstIncr, b);
      masters[0].read(4'd2, ap_address(0, 0, 0, 2), 3, 4, BurstIncr, b);

      step("exclusive pair performed as normal accesses, OKAY");
      b = new(1'b0, 4'd3, ap_address(0, 1, 0, 2), 1, 4, BurstIncr);
      b.lock = 1'b1;
      masters[0].issue(b);
      masters[0].wait_done(b);
      b = new(1'b1, 4'd3, ap_address(0, 1, 0, 2), 1, 4, BurstIncr);
      b.lock = 1'b1;
      b.fill(masters[0].rng, 1'b1);
      masters[0].issue(b);
      masters[0].wait_done(b);
      masters[0].read(4'd3, ap_address(0, 1, 0, 2), 1, 4, BurstIncr, b);

      step("SLVERR from a region on the words it touched");
      addr = ap_address(0, 2, 0, 3);
      cld_mem_set_slverr_word(addr + 32'h40, 1);
      masters[0].read(4'd4, addr, 7, 4, BurstIncr, b);
      masters[0].write(4'd4, addr, 7, 4, BurstIncr, b);
      masters[0].read(4'd4, addr + 32'h40, 1, 4, BurstIncr, b);
      masters[0].read(4'd4, addr, 15, 3, BurstIncr, b);
      cld_mem_set_slverr_word(addr + 32'h40, 0);
      masters[0].read(4'd4, addr, 7, 4, BurstIncr, b);

      step("DECERR for a destination without a table entry");
      addr = ap_address(0, 3, 0, 4);
      ap   = cld_mem_ap_of(node, addr);
      dest = ap_node_of[0][ap];
      reg_write(RegUnroute, 32'h0);
      reg_write(RegIrqStatus, 32'h3);
      drain();
      reg_write(node_reg(node, OffsetTable + 12'(4 * dest)), 32'h0);
      cld_mem_set_route(node, dest, 0);
      resume();
      masters[0].read(4'd5, addr, 7, 4, BurstIncr, b);
      masters[0].write(4'd5, addr, 7, 4, BurstIncr, b);
      reg_read(RegUnroute, data);
      if (!data[0] || data[7:2] != 6'(node) || data[13:8] != 6'(dest)) begin
        report_error("test", $sformatf(
                     "UNROUTE %08h, expected source %0d destination %0d", data, node, dest));
      end
      reg_check(RegIrqStatus, 32'h2, 32'h2);
      reg_write(RegUnroute, 32'h0);
      reg_check(RegUnroute, 32'h0, 32'h1);
      reg_write(RegIrqStatus, 32'h2);
      drain();
      reg_write(node_reg(node, OffsetTable + 12'(4 * dest)), loaded_value(node, dest));
      cld_mem_set_route(node, dest, int'(loaded_value(node, dest) & 32'h1));
      resume();
      masters[0].read(4'd5, addr, 7, 4, BurstIncr, b);
    endtask

    // Write and read back a table entry and an interface register at every node
    task automatic test_cfg_nodes();
      logic [RegWidth-1:0] data;
      logic [RegWidth-1:0] entry[MaxNodes];
      logic [RegWidth-1:0] threshold[MaxNodes];
      int dest[MaxNodes];
      cld_random rng;
      rng = new(seed * 71 + 5);
      drain();
      step("write a table entry and LAT_THRESHOLD at every node");
      for (int n = 0; n < NumNodes; n++) begin
        if (!node_is_live[n]) continue;
        dest[n] = int'(rng.below(NumNodes));
        entry[n] = rng.next();
        threshold[n] = rng.next();
        reg_write(node_reg(n, OffsetTable + 12'(4 * dest[n])), entry[n]);
        reg_write(node_reg(n, OffsetNiLatThreshold), threshold[n]);
      end

      step("read every node back");
      for (int n = 0; n < NumNodes; n++) begin
        if (!node_is_live[n]) continue;
        reg_check(node_reg(n, OffsetTable + 12'(4 * dest[n])), entry[n] & 32'hfff);
        reg_check(node_reg(n, OffsetNiLatThreshold), threshold[n], 32'hffff);
      end

      step("nodes under a region and past the mesh answer PSLVERR");
      for (int n = 0; n < MaxNodes; n++) begin
        if (n < NumNodes && node_is_live[n]) continue;
        reg_read(node_reg(n, OffsetTable), data, 1'b1);
        if (data != 0) report_error("apb", $sformatf("node %0d read %08h with PSLVERR", n, data));
        reg_read(node_reg(n, OffsetNiLatThreshold), data, 1'b1);
        if (data != 0) report_error("apb", $sformatf("node %0d read %08h with PSLVERR", n, data));
      end

      step("restore the reset values");
      for (int n = 0; n < NumNodes; n++) begin
        if (!node_is_live[n]) continue;
        reg_write(node_reg(n, OffsetTable + 12'(4 * dest[n])), loaded_value(n, dest[n]));
        reg_write(node_reg(n, OffsetNiLatThreshold), 32'hffff);
      end
      resume();
    endtask

    `include "cld_drain_check.svh"

    // Drain with reads in flight toward the corner tiles, which DRAINED must wait for
    task automatic test_cfg_drain();
      int_queue_t corners;
      cld_burst b;
      cld_random rng;
      int tile;
      rng = new(seed * 53 + 9);
      corners = corner_nodes();
      set_region_timing(6, 10, 0, 1'b1);
      foreach (corners[i]) masters[node_tile_of[corners[i]]].set_delays(0, 0);

      // Count from an empty network, because the links may hold random values before reset
      mesh_flits_in  = 0;
      mesh_flits_out = 0;
      for (int round = 0; round < 8; round++) begin
        for (int k = 0; k < 6; k++) begin
          foreach (corners[i]) begin
            tile = node_tile_of[corners[i]];
            b = new(1'b0, tile_id(k), ap_address((round + k) % NumRegions, int'(rng.below(8)), tile,
                                                 8 * round + k), 31, 4, BurstIncr);
            masters[tile].issue(b);
          end
        end

        drain_in_flight(round);
        resume();
        foreach (corners[i]) masters[node_tile_of[corners[i]]].wait_idle();
      end
      set_region_timing(2, 0, 0, 1'b0);
    endtask

    // Reads that no router can route, from pairs of nodes whose reports first meet at each level
    // of a quad tree over the node positions, reach the UNROUTE log in one cycle
    task automatic test_cfg_reports();
      int pairs[$];
  `ifdef CLD_SMALL
      pairs = '{0, 1, 4, 2, 13, 7};
  `else
      pairs = '{0, 1, 2, 11, 8, 2, 7, 33, 12, 3};
  `endif
      for (int i = 0; i < pairs.size(); i += 2) begin
        report_pair(pairs[i], pairs[i+1]);
        report_pair(pairs[i+1], pairs[i]);
      end
    endtask

    // Two tiles read an address without a route in the same tile cycle
    task automatic report_pair(int issue_first, int issue_second);
      cld_burst b[2];
      int node[2];
      int tile[2];
      int dest[2];
      int ap[2];
      int low;
      logic [AddrWidth-1:0] addr;
      logic [RegWidth-1:0] data;
      node[0] = issue_first;
      node[1] = issue_second;
      low = (node[0] < node[1]) ? 0 : 1;
      for (int i = 0; i < 2; i++) begin
        tile[i] = node_tile_of[node[i]];
        addr = ap_address(0, 3, tile[i], 20);
        ap[i] = cld_mem_ap_of(node[i], addr);
        dest[i] = ap_node_of[0][ap[i]];
        masters[tile[i]].set_delays(0, 0);
        b[i] = new(1'b0, 4'd9, addr, 3, 4, BurstIncr);
      end
      step($sformatf("nodes %0d and %0d report an unroutable destination in one cycle", node[0],
                     node[1]));

      // Clear the entries of both source routers for their destinations
      drain();
      for (int i = 0; i < 2; i++) begin
        reg_write(node_reg(node[i], OffsetTable + 12'(4 * dest[i])), 32'h0);
        cld_mem_set_route(node[i], dest[i], 0);
      end
      resume();
      reg_write(RegUnroute, 32'h0);
      reg_write(RegIrqStatus, 32'h3);
      @(posedge clk_tile);
      masters[tile[0]].issue(b[0]);
      masters[tile[1]].issue(b[1]);
      masters[tile[0]].wait_done(b[0]);
      masters[tile[1]].wait_done(b[1]);

      // Expect the lower node logged with overflow
      data = '0;
      for (int polls = 0; polls < 50 && !data[0]; polls++) reg_read(RegUnroute, data);
      if (data[1:0] != 2'b11 || data[7:2] != 6'(node[low]) || data[13:8] != 6'(dest[low]) ||
          data[16:14] != 3'(ap_dir_of[0][ap[low]]))
        report_error("test", $sformatf(
                     "UNROUTE %08h, expected node %0d, destination %0d port %0d, overflow",
                     data,
                     node[low],
                     dest[low],
                     ap_dir_of[0][ap[low]]
                     ));
      reg_check(RegIrqStatus, 32'h2, 32'h2);
      reg_write(RegUnroute, 32'h0);
      reg_check(RegUnroute, 32'h0);
      reg_write(RegIrqStatus, 32'h2);

      // Restore the entries
      drain();
      for (int i = 0; i < 2; i++) begin
        reg_write(node_reg(node[i], OffsetTable + 12'(4 * dest[i])), loaded_value(node[i], dest[i]));
        cld_mem_set_route(node[i], dest[i], int'(loaded_value(node[i], dest[i]) & 32'h1));
      end
      resume();
    endtask

    // APB transfers whose setup cycle is each of the first cycles after the network reset
    task automatic test_cfg_reset_access();
      int_queue_t corners;
      int far_node;
      int tile;
      cld_burst b;
      corners = corner_nodes();
      far_node = corners[corners.size()-1];

      // Give the entry that the first reset must clear a value
      drain();
      reg_write(node_reg(far_node, OffsetTable), 32'h5a5);
      reg_check(node_reg(far_node, OffsetTable), 32'h5a5, 32'hfff);
      resume();
      for (int delay = 0; delay < 10; delay++) begin
        step($sformatf("network reset, APB setup %0d cycles after its release", delay));
        @(negedge clk_noc);
        rst_noc_n = 1'b0;
        repeat (4) @(posedge clk_noc);
        @(negedge clk_noc);
        rst_noc_n = 1'b1;
        repeat (delay) @(posedge clk_noc);
        case (delay % 3)
          0: reg_check(RegId, 32'hca1d_0100);
          1: begin
            reg_write(RegPatience, 32'h7);
            reg_check(RegPatience, 32'h7, 32'hff);
          end
          default: begin
            reg_check(node_reg(far_node, OffsetNiLatThreshold), 32'hffff, 32'hffff);
            reg_write(node_reg(far_node, OffsetNiLatThreshold), 32'h1234);
            reg_check(node_reg(far_node, OffsetNiLatThreshold), 32'h1234, 32'hffff);
          end
        endcase
        reg_check(RegCtrl, 32'h1, 32'h1);
        reg_check(node_reg(far_node, OffsetTable), 32'h0);
      end

      step("reload the tables and carry traffic after the resets");
      mesh_flits_in  = 0;
      mesh_flits_out = 0;
      reg_write(RegPatience, 32'(CfgPatienceReset));
      model_ap_tables_reset();
      bring_up();
      foreach (corners[i]) begin
        tile = node_tile_of[corners[i]];
        for (int r = 0; r < NumRegions; r++) begin
          masters[tile].write(4'd1, ap_address(r, 1, tile, 2), 7, 4, BurstIncr, b);
          masters[tile].read(4'd1, ap_address(r, 1, tile, 2), 7, 4, BurstIncr, b);
        end
      end
    endtask

    // Reads of every access point of every region land on the right port
    task automatic test_ap_spread();
      cld_burst b;
      int seen_before[NumAxiPorts];
      int port;
      int node;
      int tile;
      for (int r = 0; r < NumRegions; r++) begin
        tile = r;
        node = tile_node_of[tile];
        step($sformatf("region %0d: reset table spreads over %0d access points", r, region_aps[r]));
        for (int e = 0; e < 8; e++) begin
          for (int p = 0; p < NumAxiPorts; p++) seen_before[p] = slaves[p].reads_seen;
          masters[tile].read(4'(e), ap_address(r, e, tile, 0), 7, 4, BurstIncr, b);
          port = port_of_region(r, e % region_aps[r]);
          if (slaves[port].reads_seen == seen_before[port]) begin
            report_error("test", $sformatf("region %0d entry %0d: no read on port %0d", r, e, port));
          end
        end

        step($sformatf("region %0d: every entry on the last access point", r));
        drain();
        reg_write(node_reg(node, OffsetApTable + 12'(32 * r)), 32'(region_aps[r]), 1'b1);
        reg_write(node_reg(node, OffsetApTable + 12'(32 * r)), 32'hf, 1'b1);
        for (int e = 0; e < 8; e++) begin
          reg_write(node_reg(node, OffsetApTable + 12'(32 * r + 4 * e)), 32'(region_aps[r] - 1));
          cld_mem_set_ap_table(node, r, e, region_aps[r] - 1);
        end
        resume();
        port = port_of_region(r, region_aps[r] - 1);
        for (int p = 0; p < NumAxiPorts; p++) seen_before[p] = slaves[p].reads_seen;
        for (int e = 0; e < 8; e++)
        masters[tile].read(4'(e), ap_address(r, e, tile, 1), 7, 4, BurstIncr, b);
        for (int p = 0; p < NumAxiPorts; p++) begin
          if (p != port && slaves[p].reads_seen != seen_before[p])
            report_error("test", $sformatf("read reached port %0d", p));
        end
        if (slaves[port].reads_seen - seen_before[port] != 8)
          report_error("test", $sformatf(
                       "port %0d took %0d reads", port, slaves[port].reads_seen - seen_before[port]));

        drain();
        for (int e = 0; e < 8; e++) begin
          reg_write(node_reg(node, OffsetApTable + 12'(32 * r + 4 * e)), 32'(e % region_aps[r]));
          cld_mem_set_ap_table(node, r, e, e % region_aps[r]);
        end
        resume();
      end
    endtask

    // Same-ID reads of one address never see the written values go backwards
    task automatic test_ordering();
      cld_tile_master writer;
      cld_tile_master reader;
      cld_burst b;
      cld_burst reads[$];
      logic [AddrWidth-1:0] addr;
      logic [31:0] previous;
      logic [31:0] value;
      int writes_left;
      writer = masters[1];
      reader = masters[NumTiles-1];
      addr   = ap_address(0, 5, 1, 0);

      step("writer counts up while a reader polls with one ID");
      b = new(1'b1, 4'd2, addr, 0, 4, BurstIncr);
      b.data[0] = '0;
      b.strb[0] = '1;
      writer.issue(b);
      writer.wait_done(b);
      writes_left = 60;
      fork
        begin
          cld_burst write_burst;
          for (int i = 1; i <= writes_left; i++) begin
            write_burst = new(1'b1, 4'd2, addr, 0, 4, BurstIncr);
            write_burst.data[0] = {4{32'(i)}};
            write_burst.strb[0] = '1;
            while (writer.outstanding() >= 4) @(posedge clk_tile);
            writer.issue(write_burst);
            repeat (writer.rng.below(20)) @(posedge clk_tile);
          end
        end
        begin
          cld_burst read_burst;
          for (int i = 0; i < 80; i++) begin
            read_burst =
                new(1'b0, 4'd9, addr, (i % 4 == 0) ? 7 : 0, 4, (i % 4 == 0) ? BurstFixed : BurstIncr);
            read_burst.check_data = 1'b0;
            while (reader.outstanding() >= 6) @(posedge clk_tile);
            reader.issue(read_burst);
            reads.push_back(read_burst);
            repeat (reader.rng.below(8)) @(posedge clk_tile);
          end
        end
      join
      writer.wait_idle();
      reader.wait_idle();

      previous = 0;
      foreach (reads[i]) begin
        for (int beat = 0; beat <= reads[i].len; beat++) begin
          value = reads[i].got_data[beat][31:0];
          if (reads[i].got_data[beat] != {4{value}} || value > 32'(writes_left)) begin
            report_error(
                "test", $sformatf(
                "read %0d beat %0d: %032h is no written value", i, beat, reads[i].got_data[beat]));
          end else if (value < previous) begin
            report_error("test", $sformatf(
                         "read %0d beat %0d: value %0d after %0d", i, beat, value, previous));
          end
          previous = value;
        end
      end
    endtask

    // STATUS.DRAINED stays 0 while a region still owes a response
    task automatic test_drain();
      logic [RegWidth-1:0] data;
      int requests_at_drained;
      int finished;
      bit seen_drained;
      set_region_timing(200, 0, 0, 1'b0);
      finished = 0;
      for (int t = 0; t < NumTiles; t++) begin
        automatic int tile = t;
        fork
          begin
            masters[tile].random_traffic(12, region_base(tile % NumRegions) + 32'(tile) * 32'h1_0000,
                                         32'h4000, 6, 0);
            finished++;
          end
        join_none
      end
      while (region_owed() == 0) @(posedge clk_noc);

      step("DRAIN set with a slow region owing responses");
      reg_write(RegCtrl, 32'h1);
      seen_drained = 1'b0;
      for (int i = 0; i < 3000 && !seen_drained; i++) begin
        reg_read(RegStatus, data);
        if (data[0]) begin
          seen_drained = 1'b1;
          requests_at_drained = region_requests();
          if (region_owed() != 0) begin
            report_error("test", $sformatf(
                         "DRAINED read 1 with %0d region responses owed", region_owed()));
          end
        end
      end
      if (!seen_drained) report_error("test", "never drained");

      step("rewrite a router table while drained");
      for (int d = 0; d < NumNodes; d++) begin
        if (loaded_value(tile_node_of[0], d) != 0) begin
          reg_write(node_reg(tile_node_of[0], OffsetTable + 12'(4 * d)), loaded_value(
                    tile_node_of[0], d));
        end
      end
      repeat (300) @(posedge clk_noc);
      if (region_requests() != requests_at_drained)
        report_error("test", "a request reached a region while drained");
      reg_check(RegStatus, 32'h1, 32'h1);

      step("resume traffic");
      resume();
      reg_check(RegStatus, 32'h0, 32'h1);
      while (finished < NumTiles) @(posedge clk_noc);
      wait_all_idle();

      step("DRAIN raced by fresh injection");
      set_region_timing(2, 0, 0, 1'b0);
      finished = 0;
      for (int t = 0; t < NumTiles; t++) begin
        automatic int tile = t;
        fork
          begin
            masters[tile].random_traffic(30, region_base(tile % NumRegions) + 32'(tile) * 32'h1_0000,
                                         32'h4000, 4, 0);
            finished++;
          end
        join_none
      end
      repeat (200) @(posedge clk_noc);
      reg_write(RegCtrl, 32'h1);
      for (int i = 0; i < 200; i++) begin
        reg_read(RegStatus, data);
        if (data[0]) begin
          requests_at_drained = region_requests();
          if (region_owed() != 0) report_error("test", "DRAINED with a region response owed");
          repeat (100) @(posedge clk_noc);
          if (region_requests() != requests_at_drained)
            report_error("test", "request after DRAINED read 1");
          break;
        end
      end
      resume();
      while (finished < NumTiles) @(posedge clk_noc);
      wait_all_idle();
    endtask

    // Tile reset with W beats owed and with a read in flight
    task automatic test_tile_reset();
      cld_tile_master victim;
      cld_burst long_write;
      cld_burst long_read;
      cld_burst first;
      int finished;
      int tile;
      tile = 1;
      victim = masters[tile];
      finished = 0;
      for (int t = 0; t < NumTiles; t++) begin
        automatic int other = t;
        if (other == tile) continue;
        fork
          begin
            masters[other].random_traffic(60, region_base(other % NumRegions
                                          ) + 32'(other) * 32'h1_0000, 32'h4000, 6, 0);
            finished++;
          end
        join_none
      end

      for (int round = 0; round < 2; round++) begin
        step($sformatf("tile %0d reset mid-%s", tile, (round == 0) ? "write" : "read"));
        victim.w_gap_pct = 80;
        long_write = new(1'b1, 4'd7, ap_address(0, 0, tile, 4), 63, 4, BurstIncr);
        long_write.fill(victim.rng, 1'b1);
        long_read = new(1'b0, 4'd7, ap_address(0, 0, tile, 8), 255, 4, BurstIncr);
        victim.issue(long_read);
        victim.issue(long_write);
        if (round == 0) begin
          while (!(long_write.accepted && victim.w_beat > 2) && !long_write.done) @(posedge clk_tile);
        end else begin
          while (long_read.beats_got < 3 && !long_read.done) @(posedge clk_tile);
        end
        @(negedge clk_tile);
        rst_tile_n[tile] = 1'b0;
        repeat (20) @(posedge clk_tile);
        victim.w_gap_pct = 0;

        // Queue same-ID traffic so it is driven in the first cycle after the reset
        first = new(1'b0, 4'd7, ap_address(0, 1, tile, 12), 7, 4, BurstIncr);
        victim.issue(first);
        @(negedge clk_tile);
        rst_tile_n[tile] = 1'b1;
        victim.wait_done(first);
        first = new(1'b1, 4'd7, ap_address(0, 2, tile, 12), 7, 4, BurstIncr);
        first.fill(victim.rng, 1'b1);
        victim.issue(first);
        victim.wait_done(first);
        first = new(1'b0, 4'd7, ap_address(0, 2, tile, 12), 7, 4, BurstIncr);
        victim.issue(first);
        victim.wait_idle();
      end
      while (finished < NumTiles - 1) @(posedge clk_noc);
      wait_all_idle();
    endtask

    // Tile reset while split reads wait on the power-up DRAIN
    task automatic test_tile_reset_drain();
      cld_tile_master victim;
      cld_tile_master neighbour;
      cld_burst held[3];
      cld_burst again[3];
      cld_burst other;
      int tile;
      int requests_before;
      int waited;
      longint released;
      tile = 9;
      victim = masters[tile];
      neighbour = masters[tile+1];
      victim.set_delays(0, 0);
      neighbour.set_delays(0, 0);

      // Load the tables but keep DRAIN set, because a read is predicted at its AR handshake
      drain();
      load_tables();
      requests_before = region_requests();

      step($sformatf("tile %0d has three reads accepted and held by DRAIN", tile));
      for (int i = 0; i < 3; i++) begin
        held[i] = new(1'b0, (i == 1) ? 4'd5 : 4'd4, ap_address(1, 2 * i, tile, 0), 15, 4,
                      BurstIncr);
        victim.issue(held[i]);
      end
      other = new(1'b0, 4'd4, ap_address(1, 0, tile + 1, 0), 15, 4, BurstIncr);
      neighbour.issue(other);
      for (waited = 0; waited < 200; waited++) begin
        if (held[0].accepted && held[1].accepted && held[2].accepted && other.accepted) break;
        @(posedge clk_tile);
      end
      if (waited == 200) report_error("test", "reads not accepted under DRAIN");
      repeat (40) @(posedge clk_tile);
      if (region_requests() != requests_before)
        report_error("test", "a read reached a region under DRAIN");

      step($sformatf("reset tile %0d for five tile cycles", tile));
      @(negedge clk_tile);
      rst_tile_n[tile] = 1'b0;
      repeat (5) @(posedge clk_tile);

      // Queue a same-ID read so it is driven in the first cycle after the reset
      again[0] = new(1'b0, 4'd4, ap_address(1, 1, tile, 1), 15, 4, BurstIncr);
      victim.issue(again[0]);
      @(negedge clk_tile);
      rst_tile_n[tile] = 1'b1;
      released = victim.cycle;
      for (waited = 0; waited < 100 && !again[0].accepted; waited++) @(posedge clk_tile);
      if (!again[0].accepted) begin
        report_error("test", "port still closed 100 tile cycles after the reset");
      end else begin
        step($sformatf("read driven after the reset taken in tile cycle %0d after it",
                       again[0].accept_cycle - released - 1));
      end

      step("clear DRAIN, then reads with the same IDs");
      again[1] = new(1'b0, 4'd5, ap_address(1, 3, tile, 1), 15, 4, BurstIncr);
      again[2] = new(1'b0, 4'd4, ap_address(1, 5, tile, 1), 15, 4, BurstIncr);
      victim.issue(again[1]);
      victim.issue(again[2]);
      resume();
      victim.wait_idle();
      neighbour.wait_idle();
      foreach (held[i]) begin
        if (held[i].beats_got != 0)
          report_error("test", $sformatf("%s returned beats", held[i].describe()));
      end

      // Expect two chunks for each read that completed and none for the dropped ones
      repeat (500) @(posedge clk_noc);
      if (region_requests() - requests_before != 8)
        report_error("test", $sformatf(
                     "regions saw %0d reads, expected 8", region_requests() - requests_before));
    endtask

    // Network reset mid-write and mid-read while tile masters carry on
    task automatic test_network_reset();
      cld_burst long_write;
      cld_burst long_read;
      cld_burst first;
      int finished;
      finished = 0;
      for (int t = 0; t < NumTiles; t++) masters[t].w_with_aw = 1'b0;
      masters[1].w_gap_pct = 80;
      long_write = new(1'b1, 4'd4, ap_address(0, 0, 1, 4), 63, 4, BurstIncr);
      long_write.fill(masters[1].rng, 1'b1);
      masters[1].issue(long_write);
      long_read = new(1'b0, 4'd4, ap_address(0, 0, 2, 8), 255, 4, BurstIncr);
      masters[2].issue(long_read);
      for (int t = 3; t < NumTiles; t++) begin
        automatic int other = t;
        fork
          begin
            masters[other].random_traffic(40, region_base(other % NumRegions
                                          ) + 32'(other) * 32'h1_0000, 32'h4000, 6, 0);
            finished++;
          end
        join_none
      end
      while (!(long_write.accepted && masters[1].w_beat > 2) && !long_write.done) @(posedge clk_tile);
      while (long_read.beats_got < 3 && !long_read.done) @(posedge clk_tile);

      step("network reset with W beats owed and a read half returned");
      @(negedge clk_noc);
      rst_noc_n = 1'b0;

      // Mark bursts outstanding at the reset, and those the tile side still
      // accepts in the two tile cycles before its synchronizer sees the reset
      for (int t = 0; t < NumTiles; t++) masters[t].note_network_reset();
      repeat (3) begin
        @(negedge clk_tile);
        for (int t = 0; t < NumTiles; t++) masters[t].note_network_reset();
      end
      repeat (20) @(posedge clk_noc);
      masters[1].w_gap_pct = 0;
      first = new(1'b0, 4'd4, ap_address(0, 1, 0, 12), 7, 4, BurstIncr);
      masters[0].issue(first);
      @(negedge clk_noc);
      rst_noc_n = 1'b1;

      step("reload tables after the reset");
      model_ap_tables_reset();
      bring_up();
      masters[0].wait_done(first);
      if (long_write.got_bresp != RespSlvErr) step("long write finished ahead of the reset");
      masters[1].read(4'd4, ap_address(0, 0, 1, 4), 63, 4, BurstIncr, first);
      masters[1].write(4'd4, ap_address(0, 0, 1, 4), 63, 4, BurstIncr, first);
      masters[1].read(4'd4, ap_address(0, 0, 1, 4), 63, 4, BurstIncr, first);
      while (finished < NumTiles - 3) @(posedge clk_noc);
      wait_all_idle();
    endtask

    // Default configuration: the west region blocks the straight route
    task automatic test_west_around();
      cld_burst b;
      int south_tile;
      int north_tile;
      int south_ap;
      int north_ap;
      int seen_before;
      int port;
      south_ap   = 0;
      north_ap   = region_aps[1] - 1;
      south_tile = node_tile_of[ap_node_of[1][south_ap]];
      north_tile = node_tile_of[ap_node_of[1][north_ap]];
      step($sformatf(
           "tile %0d uses access point %0d at node %0d",
           south_tile,
           north_ap,
           ap_node_of[1][north_ap]
           ));
      port = port_of_region(1, north_ap);
      seen_before = slaves[port].reads_seen + slaves[port].writes_seen;
      masters[south_tile].write(4'd1, ap_address(1, north_ap, south_tile, 0), 7, 4, BurstIncr, b);
      masters[south_tile].read(4'd1, ap_address(1, north_ap, south_tile, 0), 7, 4, BurstIncr, b);
      masters[south_tile].read(4'd2, ap_address(1, north_ap, south_tile, 1), 0, 2, BurstIncr, b);
      if (slaves[port].reads_seen + slaves[port].writes_seen - seen_before != 3)
        report_error("test", "west access point not used");

      step($sformatf(
           "tile %0d uses access point %0d at node %0d",
           north_tile,
           south_ap,
           ap_node_of[1][south_ap]
           ));
      masters[north_tile].write(4'd1, ap_address(1, south_ap, north_tile, 0), 7, 4, BurstIncr, b);
      masters[north_tile].read(4'd1, ap_address(1, south_ap, north_tile, 0), 7, 4, BurstIncr, b);
    endtask

    // One tile streams 128-byte reads from a center access point six hops away
    task automatic test_bandwidth();
      cld_tile_master master;
      cld_burst b;
      int tile;
      int ap;
      int issued;
      longint start_cycle;
      longint start_bytes;
      longint window_bytes;
      longint window_cycles;
      real rate;
      tile = node_tile_of[3 * CFG.mesh_x + 6];
      ap = ap_index_at(0, 3 * CFG.mesh_x + 2);
      master = masters[tile];
      master.set_delays(0, 0);
      set_region_timing(1, 0, 0, 1'b0);
      step($sformatf("tile %0d reads from access point %0d of region 0", tile, ap));
      issued = 0;
      fork
        begin
          while (issued < 4000) begin
            while (master.outstanding() >= 48) @(posedge clk_tile);
            b = new(1'b0, 4'(issued % 8), ap_address(0, ap, tile, issued % 64), 7, 4, BurstIncr);
            master.issue(b);
            issued++;
          end
        end
        begin
          repeat (3000) @(posedge clk_tile);
          start_cycle = tile_cycle;
          start_bytes = master.read_bytes;
          repeat (8000) @(posedge clk_tile);
          window_bytes = master.read_bytes - start_bytes;
          window_cycles = tile_cycle - start_cycle;
          rate = real'(window_bytes) / real'(window_cycles);
          $display("[%0t] bandwidth: %0d bytes in %0d tile cycles, %0.2f bytes per cycle (%0.1f%%)",
                   $time, window_bytes, window_cycles, rate, 100.0 * rate / 16.0);
          if (rate < 0.9 * 16.0)
            report_error("test", "interface bandwidth below 90% of the tile port");
          master.stop = 1'b1;
        end
      join_any
      issued = 4000;
      master.wait_idle();
    endtask

    // ---------------------------------------------------------------------------
    // Main sequence

    task automatic run();
      int count;
      int max_live;
      int error_pct;
      int gap_pct;
      int stall_pct;
      if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
      if (!$value$plusargs("count=%d", count)) count = 40;
      if (!$value$plusargs("max_live=%d", max_live)) max_live = 6;
      if (!$value$plusargs("error_pct=%d", error_pct)) error_pct = 0;
      if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 10;
      if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 10;
      trace = $test$plusargs("trace");
      $display("[%0t] %s: seed %0d, %0d tiles, %0d region ports", $time, test_name, seed, NumTiles,
               NumAxiPorts);

      // Hold every domain in reset, with an edge so asynchronous resets act at once
      // A reset stage whose parent starts at 0 sees no edge and clears only at the first clock
      // edge, so the assertions stay off until the reset has been held for a few cycles.
      $assertoff;
      rst_noc_n  = 1'b1;
      rst_tile_n = '1;
      #1;
      rst_noc_n  = 1'b0;
      rst_tile_n = '0;
      fill_topology();
      model_setup();
      build_tables();
      plan_routes();
      #1;
      for (int t = 0; t < NumTiles; t++) masters[t] = new(tile_vif[t], t, tile_node_of[t], seed);
      for (int p = 0; p < NumAxiPorts; p++) begin
        automatic int region = region_of_port(p);
        slaves[p] = new(
            region_vif[p],
            p,
            region,
            CFG.regions[region].addr_base,
            CFG.regions[region].addr_mask,
            seed
        );
      end
      apb = new(apb_if);
      apb_if.req = '0;
      for (int t = 0; t < NumTiles; t++) begin
        automatic int tile = t;
        fork
          masters[tile].run();
        join_none
      end
      for (int p = 0; p < NumAxiPorts; p++) begin
        automatic int port = p;
        fork
          slaves[port].run();
        join_none
      end
      repeat (10) @(posedge clk_noc);
      $asserton;
      @(negedge clk_noc);
      rst_noc_n = 1'b1;
      @(negedge clk_tile);
      rst_tile_n = '1;
      repeat (5) @(posedge clk_noc);

      if (test_name == "registers") begin
        test_registers();
        finish_test();
      end
      // Leave the table load of cfg_reset_access until after its network
      // resets, which clear the tables, and keep DRAIN set for tile_reset_drain
      if (test_name != "cfg_reset_access" && test_name != "tile_reset_drain") bring_up();
      set_tile_delays(gap_pct, stall_pct);

      case (test_name)
        "smoke": test_smoke();
        "bursts": test_bursts();
        "reverse_order": test_reverse_order();
        "errors": test_errors();
        "ap_spread": test_ap_spread();
        "ordering": test_ordering();
        "drain": test_drain();
        "tile_reset": test_tile_reset();
        "tile_reset_drain": test_tile_reset_drain();
        "network_reset": test_network_reset();
        "west_around": test_west_around();
        "bandwidth": test_bandwidth();
        "cfg_nodes": test_cfg_nodes();
        "cfg_drain": test_cfg_drain();
        "cfg_reports": test_cfg_reports();
        "cfg_reset_access": test_cfg_reset_access();
        "random": begin
          step($sformatf("%0d random bursts per tile", count));
          set_region_timing(4, 12, stall_pct, 1'b1);
          random_all(count, max_live, error_pct);
        end
        default: report_error("test", $sformatf("unknown test %s", test_name));
      endcase

      // Nothing may be left owing at the end
      repeat (50) @(posedge clk_noc);
      if (region_owed() != 0)
        report_error("test", $sformatf("%0d region responses never taken", region_owed()));
      finish_test();
    endtask

  endclass

  cld_top_tests tests;

  initial begin
    tests = new();
    tests.run();
  end

endmodule
