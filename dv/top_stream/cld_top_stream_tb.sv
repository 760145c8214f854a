// Stream build top-level testbench

module cld_top_stream_tb;
  import cld_pkg::*;
  import cld_tb_pkg::*;
  import cld_axis_pkg::*;

`ifdef CLD_SMALL
  localparam cld_cfg_t CFG = CldSmallCfg;
`else
  localparam cld_cfg_t CFG = CldDefaultCfg;
`endif

  localparam int NumTiles = num_tiles(CFG);
  localparam int NumAps = num_aps_total(CFG);
  localparam int NumEndpoints = NumTiles + NumAps;
  localparam int NumNodes = num_nodes(CFG);
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 24'h00_0008;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 24'h00_000c;
  localparam logic [ApbAddrWidth-1:0] RegPatience = 24'h00_0010;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 24'h00_0014;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 24'h00_0018;
  localparam logic [ApbAddrWidth-1:0] RegRouteErr = 24'h00_001c;
  localparam logic [ApbAddrWidth-1:0] RegUnroute = 24'h00_0020;
  localparam int StallLimit = 20000;
  localparam int TileBytesPerCycle = 16;
  localparam realtime NocPeriod = 2083;

  logic clk_noc;
  logic clk_tile;
  logic rst_noc_n;
  logic [NumTiles-1:0] rst_tile_n;
  cld_tile_axis_t [NumTiles-1:0] tile_tx;
  cld_axis_ready_t [NumTiles-1:0] tile_tx_ready;
  cld_tile_axis_t [NumTiles-1:0] tile_rx;
  cld_axis_ready_t [NumTiles-1:0] tile_rx_ready;
  cld_ap_axis_t [NumAps-1:0] ap_tx;
  cld_axis_ready_t [NumAps-1:0] ap_tx_ready;
  cld_ap_axis_t [NumAps-1:0] ap_rx;
  cld_axis_ready_t [NumAps-1:0] ap_rx_ready;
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
  longint last_progress;
  bit network_in_reset;
  int empty_last_pct;

  virtual cld_axis_if port_vif[NumEndpoints];
  cld_axis_tx txs[NumEndpoints];
  cld_axis_rx rxs[NumEndpoints];
  cld_apb_master apb;
  cld_random rng;
  bit unused_err;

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

  cld_noc_stream #(
      .CFG(CFG)
  ) dut (
      .clk_noc(clk_noc),
      .rst_noc_n(rst_noc_n),
      .clk_tile(clk_tile),
      .rst_tile_n(rst_tile_n),
      .tile_tx_i(tile_tx),
      .tile_tx_ready_o(tile_tx_ready),
      .tile_rx_o(tile_rx),
      .tile_rx_ready_i(tile_rx_ready),
      .ap_tx_i(ap_tx),
      .ap_tx_ready_o(ap_tx_ready),
      .ap_rx_o(ap_rx),
      .ap_rx_ready_i(ap_rx_ready),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq)
  );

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

  // Port bundles, tiles first, then access points
  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    cld_axis_if port_if (
        .clk  (clk_tile),
        .rst_n(rst_tile_n[t])
    );
    assign tile_tx[t] = '{
            tvalid: port_if.tx_valid,
            tdata: port_if.tx_data[127:0],
            tkeep: port_if.tx_keep[15:0],
            tlast: port_if.tx_last,
            tdest: port_if.tx_dest,
            tid: port_if.tx_id,
            tuser: port_if.tx_user
        };
    assign port_if.tx_ready = tile_tx_ready[t].tready;
    assign port_if.rx_valid = tile_rx[t].tvalid;
    assign port_if.rx_data = {128'b0, tile_rx[t].tdata};
    assign port_if.rx_keep = {16'b0, tile_rx[t].tkeep};
    assign port_if.rx_last = tile_rx[t].tlast;
    assign port_if.rx_dest = tile_rx[t].tdest;
    assign port_if.rx_id = tile_rx[t].tid;
    assign port_if.rx_user = tile_rx[t].tuser;
    assign tile_rx_ready[t].tready = port_if.rx_ready;
    initial port_vif[t] = port_if;
  end

  for (genvar a = 0; a < NumAps; a++) begin : g_ap
    cld_axis_if port_if (
        .clk  (clk_noc),
        .rst_n(rst_noc_n)
    );
    assign ap_tx[a] = '{
            tvalid: port_if.tx_valid,
            tdata: port_if.tx_data,
            tkeep: port_if.tx_keep,
            tlast: port_if.tx_last,
            tdest: port_if.tx_dest,
            tid: port_if.tx_id,
            tuser: port_if.tx_user
        };
    assign port_if.tx_ready = ap_tx_ready[a].tready;
    assign port_if.rx_valid = ap_rx[a].tvalid;
    assign port_if.rx_data = ap_rx[a].tdata;
    assign port_if.rx_keep = ap_rx[a].tkeep;
    assign port_if.rx_last = ap_rx[a].tlast;
    assign port_if.rx_dest = ap_rx[a].tdest;
    assign port_if.rx_id = ap_rx[a].tid;
    assign port_if.rx_user = ap_rx[a].tuser;
    assign ap_rx_ready[a].tready = port_if.rx_ready;
    initial port_vif[NumTiles+a] = port_if;
  end

  cld_apb_if apb_if (
      .clk  (clk_noc),
      .rst_n(rst_noc_n)
  );
  assign apb_req = apb_if.req;
  assign apb_if.rsp = apb_rsp;

  // Follow the credits of every ejection link
  bind cld_mesh cld_ejection_probe #(
      .CFG(CFG)
  ) u_ejection_probe (
      .clk_i(clk_i),
      .node_rst_ni(node_rst_ni),
      .local_out_flit_o(local_out_flit_o),
      .local_out_credit_i(local_out_credit_i)
  );

  // ---------------------------------------------------------------------------
  // Watchdog and progress

  function automatic longint progress_count();
    longint count;
    count = longint'(cld_stream_delivered()) + longint'(cld_stream_discarded());
    for (int e = 0; e < NumEndpoints; e++) begin
      if (txs[e] == null) continue;
      count += txs[e].beats_done + rxs[e].beats_received;
    end
    return count;
  endfunction

  function automatic bit traffic_pending();
    if (cld_stream_outstanding() != 0) return 1'b1;
    for (int e = 0; e < NumEndpoints; e++) if (txs[e] != null && txs[e].busy()) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk_tile) tile_cycle++;

  always @(posedge clk_noc) begin
    longint count;
    noc_cycle++;
    if (txs[0] != null && noc_cycle % 64 == 0) begin
      count = progress_count();
      if (count != last_progress || !traffic_pending()) begin
        last_progress = count;
        last_progress_cycle = noc_cycle;
      end
      if (noc_cycle - last_progress_cycle > StallLimit) begin
        $display("[%0t] watchdog: traffic pending and no beat moved for %0d cycles", $time,
                 StallLimit);
        dump_pending();
        report_error("watchdog", "stall");
        finish_test();
      end
    end
    if (noc_cycle > max_cycles) begin
      $display("[%0t] watchdog: cycle limit %0d reached", $time, max_cycles);
      report_error("watchdog", "cycle limit");
      finish_test();
    end
    if (noc_cycle % 20000 == 0) begin
      $display("[%0t] cycle %0d: %0d frames delivered, %0d waiting, %0d errors", $time, noc_cycle,
               cld_stream_delivered(), cld_stream_outstanding(),
               total_errors + cld_stream_errors());
    end
  end

  function automatic void dump_pending();
    int shown;
    shown = 0;
    for (int e = 0; e < NumEndpoints; e++) begin
      if (txs[e].busy() && shown < 12) begin
        $display("  %s: %0d frames queued, frame in progress at beat %0d, valid %0b", txs[e].name,
                 txs[e].queue.size(), txs[e].beat, txs[e].on);
        shown++;
      end
      if (cld_stream_outstanding_to(e) != 0 && shown < 12) begin
        $display("  %s: %0d frames expected, %0d frames received, ready %0b", rxs[e].name,
                 cld_stream_outstanding_to(e), rxs[e].frames_received, rxs[e].ready);
        shown++;
      end
    end
  endfunction

  task automatic finish_test();
    int model_errors;
    model_errors = cld_stream_finish();
    if (total_errors + model_errors == 0) begin
      $display("PASS %s (%0d network cycles)", test_name, noc_cycle);
      cld_coverage_save();
      $finish;
    end else begin
      $display("FAIL %s: %0d testbench errors, %0d model errors", test_name, total_errors,
               model_errors);
      $fatal(1, "test failed");
    end
  endtask

  function automatic void step(string message);
    $display("[%0t] %s: %s", $time, test_name, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Topology

  `include "cld_model_dpi.svh"

  import "DPI-C" function int cld_stream_tx_credits(
    input int endpoint,
    input int index
  );
  import "DPI-C" function int cld_stream_windows_whole();

  // Keep the tests and their helpers in a class, so that each task is
  // compiled once instead of at every call
  class cld_stream_tests;

    function automatic int endpoint_node(int endpoint);
      return cld_model_endpoint_node(endpoint);
    endfunction

    function automatic int endpoint_code(int endpoint);
      return cld_stream_endpoint_code(endpoint);
    endfunction

    // Look the topology up in tables filled once at the start, because every call
    // of a configuration function with a variable argument is compiled in full
    bit node_is_live[MaxNodes];
    int node_tile_of[MaxNodes];
    int tile_node_of[MaxNodes];
    int ap_base_of[MaxRegions];

    function automatic void fill_topology();
      for (int n = 0; n < NumNodes; n++) begin
        node_is_live[n] = node_live(CFG, n);
        node_tile_of[n] = node_tile(CFG, n);
      end
      for (int t = 0; t < NumTiles; t++) tile_node_of[t] = tile_node(CFG, t);
      for (int r = 0; r < int'(CFG.num_regions); r++) ap_base_of[r] = ap_base(CFG, r);
    endfunction

    function automatic int tile_at(int x, int y);
      return node_tile_of[y * CFG.mesh_x + x];
    endfunction

    function automatic logic [ApbAddrWidth-1:0] node_reg(int node, logic [CfgOffsetWidth-1:0] offset);
      return 24'h10_0000 | (ApbAddrWidth'(node) << 12) | ApbAddrWidth'(offset);
    endfunction

    function automatic logic [ApbAddrWidth-1:0] stream_reg(int endpoint, int offset);
      return node_reg(endpoint_node(endpoint), CfgOffsetWidth'(cld_stream_block_offset(endpoint) +
                                                             offset));
    endfunction

    // Compare the model's endpoint numbering with the build's
    function automatic void check_topology();
      int index;
      if (cld_model_num_endpoints() != NumEndpoints)
        report_error("model", $sformatf("%0d endpoints in the model", cld_model_num_endpoints()));
      for (int t = 0; t < NumTiles; t++) begin
        if (cld_model_endpoint_node(t) != tile_node(CFG, t) || cld_model_endpoint_port(t) != 4)
          report_error("model", $sformatf("tile %0d numbered differently", t));
      end
      for (int r = 0; r < int'(CFG.num_regions); r++) begin
        for (int k = 0; k < num_aps(CFG, r); k++) begin
          index = NumTiles + ap_base(CFG, r) + k;
          if (cld_model_endpoint_node(index) != ap_node(CFG, r, k) ||
              cld_model_endpoint_port(index) != ap_dir(CFG, r, k))
            report_error("model", $sformatf("access point %0d numbered differently", index));
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Routing tables from the reference model

    logic [RegWidth-1:0] table_entry[MaxNodes][MaxNodes];
    logic [RegWidth-1:0] loaded_entry[MaxNodes][MaxNodes];
    int graph_source[$];
    int graph_destination[$];

    // Every pair of endpoints, data one way and credits back
    function automatic void graph_all_pairs();
      graph_source.delete();
      graph_destination.delete();
      for (int s = 0; s < NumEndpoints; s++) begin
        for (int d = 0; d < NumEndpoints; d++) begin
          if (s == d) continue;
          graph_source.push_back(s);
          graph_destination.push_back(d);
        end
      end
    endfunction

    function automatic void graph_flow(int source, int destination);
      graph_source.push_back(source);
      graph_destination.push_back(destination);
    endfunction

    function automatic void build_tables(bit adaptive);
      int s;
      int d;
      cld_model_graph_clear();
      foreach (graph_source[i]) begin
        s = graph_source[i];
        d = graph_destination[i];
        if (cld_model_graph_add(endpoint_node(s), cld_model_endpoint_port(s), endpoint_node(d),
                                cld_model_endpoint_port(d), 0) < 0 ||
            cld_model_graph_add(endpoint_node(d), cld_model_endpoint_port(d), endpoint_node(s),
                                cld_model_endpoint_port(s), 1) < 0)
          report_error("model", $sformatf("flow %0d to %0d refused by the graph", s, d));
      end
      if (cld_model_build(int'(adaptive)) != 0) report_error("model", "table build failed");
      if (cld_model_check() != 0) report_error("model", "table check failed");
      for (int n = 0; n < NumNodes; n++) begin
        for (int e = 0; e < NumNodes; e++) begin
          table_entry[n][e] = node_is_live[n] ? RegWidth'(cld_model_table_entry(n, e)) : '0;
        end
      end
      step($sformatf("%s tables for %0d flows, adaptiveness %0.3f", adaptive ? "adaptive" : "escape",
                     graph_source.size(), cld_model_adaptiveness()));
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
                             logic [RegWidth-1:0] mask = '1, input string what = "");
      logic [RegWidth-1:0] data;
      reg_read(addr, data);
      if ((data & mask) != (expected & mask)) begin
        report_error("apb", $sformatf(
                     "read %06h %s = %08h, expected %08h", addr, what, data & mask, expected & mask));
      end
    endtask

    task automatic wait_drained(int limit = 3000);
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

    // Clear DRAIN and let the model judge the frames that waited for it
    task automatic resume();
      reg_write(RegCtrl, 32'h0);
      cld_stream_hold(0);
    endtask

    // Write every entry that differs from what the routers hold
    task automatic load_tables();
      int written;
      written = 0;
      for (int n = 0; n < NumNodes; n++) begin
        if (!node_is_live[n]) continue;
        for (int d = 0; d < NumNodes; d++) begin
          cld_stream_set_route(n, d, int'(table_entry[n][d][0]));
          if (table_entry[n][d] == loaded_entry[n][d]) continue;
          reg_write(node_reg(n, OffsetTable + 12'(4 * d)), table_entry[n][d]);
          loaded_entry[n][d] = table_entry[n][d];
          written++;
        end
      end
      step($sformatf("%0d table entries written", written));
    endtask

    function automatic void forget_tables();
      for (int n = 0; n < MaxNodes; n++) for (int d = 0; d < MaxNodes; d++) loaded_entry[n][d] = '0;
    endfunction

    // ---------------------------------------------------------------------------
    // Flow contexts

    int tx_used[NumEndpoints];
    int rx_used[NumEndpoints];
    int slots_used[NumEndpoints];
    int flow_window[NumEndpoints][NumEndpoints];
    int flows_of[NumEndpoints][$];

    task automatic write_tx_flow(int endpoint, int index, logic [RegWidth-1:0] value);
      bit refused;
      refused = cld_stream_tx_flow_write(endpoint, index, value) != 0;
      reg_write(stream_reg(endpoint, int'(OffsetStreamTxFlow) + 4 * index), value, refused);
    endtask

    task automatic write_rx_flow(int endpoint, int index, logic [RegWidth-1:0] value);
      bit refused;
      refused = cld_stream_rx_flow_write(endpoint, index, value) != 0;
      reg_write(stream_reg(endpoint, int'(OffsetStreamRxFlow) + 8 * index), value, refused);
    endtask

    task automatic write_rx_window(int endpoint, int index, logic [RegWidth-1:0] value);
      bit refused;
      refused = cld_stream_rx_window_write(endpoint, index, value) != 0;
      reg_write(stream_reg(endpoint, int'(OffsetStreamRxWindow) + 8 * index), value, refused);
    endtask

    function automatic bit can_connect(int source, int destination, int window);
      return source != destination && flow_window[source][destination] == 0 &&
          tx_used[source] < StreamFlows && rx_used[destination] < StreamFlows &&
          slots_used[destination] + window <= StreamSlots;
    endfunction

    // Program one flow while drained: transmit context, receive window and receive context
    task automatic connect(int source, int destination, int window, bit express = 1'b0,
                           int expected = 0, bit enable = 1'b1);
      if (!can_connect(source, destination, window)) begin
        report_error("test", $sformatf("no room for a flow from %0d to %0d", source, destination));
        return;
      end
      write_tx_flow(source, tx_used[source], RegWidth'(endpoint_code(destination)) |
                    (RegWidth'(express) << 15) | (RegWidth'(window) << 16));
      write_rx_window(destination, rx_used[destination], RegWidth'(slots_used[destination]) |
                      (RegWidth'(window) << 16));
      write_rx_flow(destination, rx_used[destination], RegWidth'(endpoint_code(source)) |
                    (RegWidth'(enable) << 15) | (RegWidth'(expected & 8'hff) << 16));
      tx_used[source]++;
      rx_used[destination]++;
      slots_used[destination] += window;
      flow_window[source][destination] = window;
      flows_of[source].push_back(destination);
    endtask

    function automatic void forget_flows();
      for (int e = 0; e < NumEndpoints; e++) begin
        tx_used[e] = 0;
        rx_used[e] = 0;
        slots_used[e] = 0;
        flows_of[e].delete();
        for (int d = 0; d < NumEndpoints; d++) flow_window[e][d] = 0;
      end
    endfunction

    // Connect each source to a few random destinations
    function automatic void plan_random(int per_source, int source_list[$], int destination_list[$],
                                        ref int plan_source[$], ref int plan_destination[$],
                                        ref int plan_window[$]);
      int planned_tx[NumEndpoints];
      int planned_rx[NumEndpoints];
      int planned_slots[NumEndpoints];
      bit taken[NumEndpoints][NumEndpoints];
      int windows[4];
      int source;
      int destination;
      int window;
      windows = '{2, 4, 8, 16};
      for (int round = 0; round < per_source; round++) begin
        foreach (source_list[i]) begin
          source = source_list[i];
          for (int attempt = 0; attempt < 20; attempt++) begin
            destination = destination_list[rng.below(destination_list.size())];
            window = windows[rng.below(4)];
            if (destination == source || taken[source][destination] ||
                planned_tx[source] >= StreamFlows || planned_rx[destination] >= StreamFlows ||
                planned_slots[destination] + window > StreamSlots)
              continue;
            taken[source][destination] = 1'b1;
            planned_tx[source]++;
            planned_rx[destination]++;
            planned_slots[destination] += window;
            plan_source.push_back(source);
            plan_destination.push_back(destination);
            plan_window.push_back(window);
            break;
          end
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Traffic

    function automatic cld_frame make_frame(int source, int destination, int beats, int hole_pct = 0,
                                            int zero_pct = 0, bit empty_last = 1'b1);
      cld_frame frame;
      frame = new(source, 9'(endpoint_code(destination)), cld_stream_endpoint_bytes(source));
      frame.fill(txs[source].rng, beats, hole_pct, zero_pct, empty_last);
      return frame;
    endfunction

    function automatic cld_frame make_bytes(int source, int destination, int byte_count);
      cld_frame frame;
      frame = new(source, 9'(endpoint_code(destination)), cld_stream_endpoint_bytes(source));
      frame.fill_bytes(txs[source].rng, byte_count);
      return frame;
    endfunction

    function automatic cld_frame make_raw(int source, logic [8:0] tdest, int beats);
      cld_frame frame;
      frame = new(source, tdest, cld_stream_endpoint_bytes(source));
      frame.fill(txs[source].rng, beats, 0, 0);
      return frame;
    endfunction

    // Draw a length: one byte, one packet, a few packets or a long frame
    function automatic cld_frame random_frame(int source, int destination, int max_beats);
      int kind;
      int bytes;
      bit empty_last;
      kind  = int'(rng.below(100));
      bytes = cld_stream_endpoint_bytes(source);
      if (kind < 10) return make_bytes(source, destination, 1 + int'(rng.below(bytes)));
      empty_last = rng.chance(empty_last_pct);
      if (kind < 60)
        return make_frame(source, destination, 1 + int'(rng.below(128 / bytes)), 40, 3, empty_last);
      if (kind < 90)
        return make_frame(source, destination, 1 + int'(rng.below(3 * 128 / bytes)), 40, 3,
                          empty_last);
      return make_frame(source, destination, 1 + int'(rng.below(max_beats)), 40, 3, empty_last);
    endfunction

    task automatic random_traffic(int source, int count, int max_beats, int depth = 4);
      int destination;
      for (int i = 0; i < count; i++) begin
        if (flows_of[source].size() == 0) return;
        destination = flows_of[source][rng.below(flows_of[source].size())];
        while (txs[source].queue.size() >= depth) begin
          if (source < NumTiles) @(posedge clk_tile);
          else @(posedge clk_noc);
        end
        txs[source].send(random_frame(source, destination, max_beats));
      end
    endtask

    // Random frames from every listed source, in parallel
    task automatic random_all(int sources[$], int count, int max_beats);
      int finished;
      finished = 0;
      foreach (sources[i]) begin
        automatic int source = sources[i];
        fork
          begin
            random_traffic(source, count, max_beats);
            finished++;
          end
        join_none
      end
      while (finished < sources.size()) @(posedge clk_noc);
    endtask

    // Wait for every frame; print the logs and contexts if traffic stops moving
    task automatic wait_delivered(int limit = 15000);
      longint count;
      longint moved_cycle;
      count = progress_count();
      moved_cycle = noc_cycle;
      while (traffic_pending()) begin
        @(posedge clk_noc);
        if (progress_count() != count) begin
          count = progress_count();
          moved_cycle = noc_cycle;
        end
        if (noc_cycle - moved_cycle > limit) begin
          report_error("test", $sformatf("%0d frames still expected and nothing moved for %0d cycles",
                                         cld_stream_outstanding(), limit));
          diagnose();
          return;
        end
      end
      repeat (20) @(posedge clk_noc);
    endtask

    task automatic diagnose();
      logic [RegWidth-1:0] data;
      dump_pending();
      apb.read(RegStatus, data, unused_err);
      $display("  STATUS %08h", data);
      apb.read(RegUnroute, data, unused_err);
      $display("  UNROUTE %08h", data);
      apb.read(RegRouteErr, data, unused_err);
      $display("  ROUTE_ERR %08h", data);
      for (int e = 0; e < NumEndpoints; e++) begin
        if (!txs[e].busy() && cld_stream_outstanding_to(e) == 0 && tx_used[e] == 0) continue;
        apb.read(stream_reg(e, int'(OffsetStreamStatus)), data, unused_err);
        $display("  endpoint %0d (%03h): SSTATUS %08h", e, endpoint_code(e), data);
        for (int c = 0; c < tx_used[e]; c++) begin
          apb.read(stream_reg(e, int'(OffsetStreamTxFlow) + 4 * c), data, unused_err);
          $display("    TX_FLOW[%0d] %08h, model %08h", c, data, cld_stream_tx_flow_read(e, c));
        end
        for (int c = 0; c < rx_used[e]; c++) begin
          apb.read(stream_reg(e, int'(OffsetStreamRxFlow) + 8 * c), data, unused_err);
          $display("    RX_FLOW[%0d] %08h, model %08h", c, data, cld_stream_rx_flow_read(e, c));
        end
      end
    endtask

    function automatic void set_delays(int gap_pct, int stall_pct);
      for (int e = 0; e < NumEndpoints; e++) begin
        txs[e].gap_pct   = gap_pct;
        rxs[e].stall_pct = stall_pct;
      end
    endfunction

    function automatic longint received_beats();
      longint count;
      count = 0;
      for (int e = 0; e < NumEndpoints; e++) count += rxs[e].beats_received;
      return count;
    endfunction

    // ---------------------------------------------------------------------------
    // Resets, asserted away from both handshake edges

    task automatic tile_reset(int tile, bit on);
      @(posedge clk_tile);
      #300;
      rst_tile_n[tile] = !on;
      cld_stream_reset_edge(tile, 1, 1);
    endtask

    task automatic network_reset(bit on);
      @(posedge clk_noc);
      #300;
      rst_noc_n = !on;
      network_in_reset = on;
      cld_stream_reset_edge(-1, 0, 0);
      for (int t = 0; t < NumTiles; t++) begin
        txs[t].network_reset = on;
        txs[t].network_reset_cycles = 0;
      end
      if (on) begin
        for (int t = 0; t < NumTiles; t++) cld_stream_doom_tx(t);
        for (int a = NumTiles; a < NumEndpoints; a++) cld_stream_reset_edge(a, 1, 1);
        cld_stream_clear();
        cld_stream_hold(1);
        forget_flows();
        forget_tables();
      end
    endtask

    // Global setup after a network reset: tables loaded, DRAIN still set
    task automatic bring_up();
      wait_drained();
      load_tables();
    endtask

    // ---------------------------------------------------------------------------
    // Tests

    // Reset values, refusal unless drained, and window sizes (finding R5)
    task automatic test_registers();
      logic [RegWidth-1:0] value;
      int tile;
      int ap;
      int node;
      int other;
      int sizes_bad[7];
      int dead_dir;
      tile = 0;
      ap = NumTiles;
      other = NumTiles - 1;
      sizes_bad = '{3, 5, 6, 12, 48, 65, 127};

      step("reset values of a tile block and an access-point block");
      for (int e = tile; e <= ap; e += ap - tile) begin
        reg_check(stream_reg(e, int'(OffsetStreamCtrl)), 32'h0, '1, "SCTRL");
        reg_check(stream_reg(e, int'(OffsetStreamBucketRate)), 32'd13, '1, "SBUCKET_RATE");
        reg_check(stream_reg(e, int'(OffsetStreamBucketDepth)), 32'd4, '1, "SBUCKET_DEPTH");
        reg_check(stream_reg(e, int'(OffsetStreamStatus)), 32'h0, '1, "SSTATUS");
        for (int c = 0; c < StreamFlows; c++) begin
          reg_check(stream_reg(e, int'(OffsetStreamTxFlow) + 4 * c), 32'h0, '1, "TX_FLOW");
          reg_check(stream_reg(e, int'(OffsetStreamRxFlow) + 8 * c), 32'h0, '1, "RX_FLOW");
          reg_check(stream_reg(e, int'(OffsetStreamRxWindow) + 8 * c), 32'h0, '1, "RX_WINDOW");
        end
      end

      step("a block for a port without an endpoint answers PSLVERR");
      node = tile_node_of[tile];
      dead_dir = -1;
      for (int d = 0; d < 4; d++) if (!port_region(CFG, node)[d]) dead_dir = d;
      reg_read(node_reg(node, 12'(12'h800 + 12'h100 * dead_dir)), value, 1'b1);

      step("flow writes refused unless drained");
      reg_write(RegCtrl, 32'h0);
      reg_write(stream_reg(tile, int'(OffsetStreamTxFlow)),
                32'h0010_0000 | RegWidth'(endpoint_code(other)), 1'b1);
      reg_write(stream_reg(tile, int'(OffsetStreamRxWindow)), 32'h0010_0000, 1'b1);
      reg_write(stream_reg(tile, int'(OffsetStreamCtrl)), 32'h1, 1'b1);
      reg_check(stream_reg(tile, int'(OffsetStreamTxFlow)), 32'h0, '1, "TX_FLOW after refusal");
      reg_check(stream_reg(tile, int'(OffsetStreamCtrl)), 32'h0, '1, "SCTRL after refusal");
      drain();

      step("transmit windows: powers of two up to 64 taken, others refused");
      for (int shift = 0; shift <= 6; shift++) begin
        value = RegWidth'(endpoint_code(other)) | (RegWidth'(1 << shift) << 16) | 32'hff00_0000;
        write_tx_flow(tile, 1, value);
        reg_check(stream_reg(tile, int'(OffsetStreamTxFlow) + 4), RegWidth'(
                  cld_stream_tx_flow_read(tile, 1)), '1, "TX_FLOW");
      end
      foreach (sizes_bad[i]) begin
        write_tx_flow(tile, 1, RegWidth'(endpoint_code(other)) | (RegWidth'(sizes_bad[i]) << 16));
        reg_check(stream_reg(tile, int'(OffsetStreamTxFlow) + 4), RegWidth'(
                  cld_stream_tx_flow_read(tile, 1)), '1, "TX_FLOW after a refused window");
      end
      step("receive windows: size and base checked");
      write_rx_window(ap, 2, 32'h0040_0000);
      reg_check(stream_reg(ap, int'(OffsetStreamRxWindow) + 16), 32'h0040_0000, '1, "RX_WINDOW");
      foreach (sizes_bad[i]) begin
        write_rx_window(ap, 2, RegWidth'(sizes_bad[i]) << 16);
        reg_check(stream_reg(ap, int'(OffsetStreamRxWindow) + 16), 32'h0040_0000, '1,
                  "RX_WINDOW after a refused size");
      end
      write_rx_window(ap, 2, 32'h0008_003c);
      write_rx_window(ap, 2, 32'h0040_0001);
      write_rx_window(ap, 2, 32'h0008_0038);
      reg_check(stream_reg(ap, int'(OffsetStreamRxWindow) + 16), 32'h0008_0038, '1, "RX_WINDOW");
      write_rx_window(ap, 2, 32'h0001_003f);
      reg_check(stream_reg(ap, int'(OffsetStreamRxWindow) + 16), 32'h0001_003f, '1, "RX_WINDOW");

      step("receive context and bucket registers");
      write_rx_flow(ap, 7, 32'h005a_8000 | RegWidth'(endpoint_code(tile)));
      reg_check(stream_reg(ap, int'(OffsetStreamRxFlow) + 56), RegWidth'(cld_stream_rx_flow_read(
                ap, 7)), '1, "RX_FLOW");
      reg_write(stream_reg(ap, int'(OffsetStreamBucketRate)), 32'h40);
      reg_check(stream_reg(ap, int'(OffsetStreamBucketRate)), 32'h40, 32'hff, "SBUCKET_RATE");
      reg_write(stream_reg(ap, int'(OffsetStreamBucketDepth)), 32'h9);
      reg_check(stream_reg(ap, int'(OffsetStreamBucketDepth)), 32'h9, 32'hf, "SBUCKET_DEPTH");
      reg_write(stream_reg(ap, int'(OffsetStreamCtrl)), 32'h1);
      reg_check(stream_reg(ap, int'(OffsetStreamCtrl)), 32'h1, 32'h1, "SCTRL");

      step("disable the transmit context and restore reset values");
      write_tx_flow(tile, 1, RegWidth'(endpoint_code(other)) | 32'h0000_8000);
      reg_check(stream_reg(tile, int'(OffsetStreamTxFlow) + 4), RegWidth'(
                cld_stream_tx_flow_read(tile, 1)), '1, "TX_FLOW disabled");
      write_tx_flow(tile, 1, 32'h0);
      write_rx_flow(ap, 7, 32'h0);
      reg_write(stream_reg(ap, int'(OffsetStreamBucketRate)), 32'd13);
      reg_write(stream_reg(ap, int'(OffsetStreamBucketDepth)), 32'd4);
      reg_write(stream_reg(ap, int'(OffsetStreamCtrl)), 32'h0);
      resume();
    endtask

    // A few frames on every kind of flow
    task automatic test_smoke();
      int pairs[$];
      int source;
      int destination;
  `ifdef CLD_SMALL
      for (int t = 0; t < NumTiles; t++) pairs.push_back(t * 1000 + (t + 1) % NumTiles);
      for (int t = 0; t < NumTiles; t++) pairs.push_back(t * 1000 + NumTiles + t % NumAps);
      for (int a = 0; a < NumAps; a++) pairs.push_back((NumTiles + a) * 1000 + (3 * a) % NumTiles);
      pairs.push_back(NumTiles * 1000 + NumEndpoints - 1);
  `else
      pairs = '{0 * 1000 + 18, 18 * 1000 + 36, 36 * 1000 + 55, 55 * 1000 + 0, 0 * 1000 + NumTiles,
                36 * 1000 + NumEndpoints - 1, NumTiles * 1000 + 55,
                (NumTiles + ap_base_of[1]) * 1000 + 18,
                NumTiles * 1000 + NumTiles + ap_base_of[1]};
      graph_source.delete();
      graph_destination.delete();
      foreach (pairs[i]) graph_flow(pairs[i] / 1000, pairs[i] % 1000);
      build_tables(1'b0);
      load_tables();
  `endif
      foreach (pairs[i]) connect(pairs[i] / 1000, pairs[i] % 1000, 8);
      resume();
      step($sformatf("four frames on each of %0d flows", pairs.size()));
      for (int round = 0; round < 4; round++) begin
        foreach (pairs[i]) begin
          source = pairs[i] / 1000;
          destination = pairs[i] % 1000;
          txs[source].send(random_frame(source, destination, 20));
        end
      end
      wait_delivered();
    endtask

    // Check every context's sequence numbers against the packets the model counted
    task automatic check_sequences();
      for (int e = 0; e < NumEndpoints; e++) begin
        for (int c = 0; c < tx_used[e]; c++) begin
          reg_check(stream_reg(e, int'(OffsetStreamTxFlow) + 4 * c), RegWidth'(
                    cld_stream_tx_flow_read(e, c)), '1, $sformatf("TX_FLOW[%0d] of %0d", c, e));
        end
        for (int c = 0; c < rx_used[e]; c++) begin
          reg_check(stream_reg(e, int'(OffsetStreamRxFlow) + 8 * c), RegWidth'(
                    cld_stream_rx_flow_read(e, c)), '1, $sformatf("RX_FLOW[%0d] of %0d", c, e));
        end
      end
    endtask

    // Frame lengths from one byte to eight packets, TKEEP holes, both width conversions
    task automatic test_frames();
      int sources[4];
      int destinations[4];
      int byte_counts[17];
      int source;
      int destination;
      int bytes;
      sources = '{0, 1, NumTiles + 3, NumTiles + 4};
      destinations = '{5, NumTiles + 2, 6, NumTiles + 7};
      byte_counts = '{1, 2, 15, 16, 17, 31, 32, 33, 64, 127, 128, 129, 255, 256, 257, 500, 1024};
      for (int i = 0; i < 4; i++) connect(sources[i], destinations[i], 16);
      resume();
      for (int i = 0; i < 4; i++) begin
        source = sources[i];
        destination = destinations[i];
        bytes = cld_stream_endpoint_bytes(source);
        step($sformatf("%0d-byte endpoint %0d to %0d-byte endpoint %0d", bytes, source,
                       cld_stream_endpoint_bytes(destination), destination));
        foreach (byte_counts[k]) txs[source].send(make_bytes(source, destination, byte_counts[k]));
        for (int beats = 1; beats <= 20; beats++) begin
          txs[source].send(make_frame(source, destination, beats, 100, 0));
          txs[source].send(make_frame(source, destination, beats, 0, 25));
        end

        // Last beats with one half or both halves empty
        for (int beats = 1; beats <= 4; beats++) begin
          for (int pattern = 0; pattern < 3; pattern++) begin
            cld_frame frame;
            frame = make_frame(source, destination, beats, 0, 0);
            frame.keep[beats-1] = (pattern == 0) ? 32'h0 : (pattern == 1) ? 32'h0000_ffff :
                32'hffff_0000;
            frame.keep[beats-1] &= frame.full_keep();
            txs[source].send(frame);
          end
        end
      end
      wait_delivered();

      step("sequence numbers against the packet count");
      drain();
      check_sequences();
      resume();
    endtask

    // Per-flow order through several sequence wraps with adaptive routes
    task automatic test_order_wraps(int count);
      int first;
      int last;
      int others[$];
      int plan_source[$];
      int plan_destination[$];
      int plan_window[$];
      int packets;
      first = tile_at(0, 0);
      last  = tile_at(CFG.mesh_x - 1, CFG.mesh_y - 1);
      reg_write(RegPatience, 32'h1);
      connect(first, last, 64);
      connect(last, first, 1);
      for (int e = 0; e < NumEndpoints; e++) if (e != first && e != last) others.push_back(e);
      plan_random(2, others, others, plan_source, plan_destination, plan_window);
      foreach (plan_source[i]) connect(plan_source[i], plan_destination[i], plan_window[i]);
      resume();
      rxs[last].stall_pct = 20;

      step($sformatf("%0d frames from endpoint %0d to %0d with window 64, cross traffic on %0d flows",
                     count, first, last, plan_source.size()));
      fork
        begin
          for (int i = 0; i < count; i++) begin
            while (txs[first].queue.size() >= 8) @(posedge clk_tile);
            txs[first].send(make_frame(first, last, rng.chance(80) ? 1 + int'(rng.below(2)) : 9, 20,
                                       0));
          end
        end
        begin
          for (int i = 0; i < count / 3; i++) begin
            while (txs[last].queue.size() >= 4) @(posedge clk_tile);
            txs[last].send(make_frame(last, first, 1 + int'(rng.below(8)), 20, 0));
          end
        end
        random_all(others, count / 20, 24);
      join
      wait_delivered();

      packets = cld_stream_flow_packets(first, last);
      step($sformatf("%0d packets on the window-64 flow (%0d sequence wraps), %0d on the window-1 flow",
                     packets, packets / 256, cld_stream_flow_packets(last, first)));
      if (packets < 3 * 256) report_error("test", "fewer than three sequence wraps");
      drain();
      check_sequences();
      resume();
    endtask

    // Eight flows into one receiver that stalls and stops for a while
    task automatic test_fan_in();
      int receiver;
      int sources[$];
      receiver = tile_at(CFG.mesh_x - 1, 0);
      for (int e = 0; e < NumEndpoints && sources.size() < 5; e++)
      if (e != receiver && e < NumTiles) sources.push_back(e);
      for (int a = 0; a < 3; a++) sources.push_back(NumTiles + a * (NumAps / 3));
      foreach (sources[i]) connect(sources[i], receiver, 8);
      resume();
      rxs[receiver].stall_pct = 60;

      step($sformatf("%0d sources into endpoint %0d, windows of 8 fill its 64 slots", sources.size(),
                     receiver));
      fork
        random_all(sources, 30, 40);
        begin
          for (int i = 0; i < 4; i++) begin
            repeat (1500) @(posedge clk_tile);
            rxs[receiver].hold = 1'b1;
            repeat (600) @(posedge clk_tile);
            rxs[receiver].hold = 1'b0;
          end
        end
      join
      wait_delivered();
    endtask

    // Beats a held receiver lets its sender place, for one window size
    task automatic hold_and_count(int source, int destination, int window, output longint beats);
      longint settled;
      longint start;
      start = txs[source].beats_done;
      rxs[destination].hold = 1'b1;
      for (int i = 0; i < window + 24; i++) txs[source].send(make_frame(source, destination, 8));
      repeat (3000) @(posedge clk_tile);
      settled = txs[source].beats_done;
      repeat (1000) @(posedge clk_tile);
      beats = txs[source].beats_done - start;
      if (beats != settled - start)
        report_error("test", $sformatf("window %0d: sender still moving with the receiver held",
                                       window));
      step($sformatf("window %0d: the sender placed %0d beats (%0d packets) against a held receiver",
                     window, beats, beats / 8));
      if (beats < 8 * window)
        report_error("test", $sformatf("window %0d: fewer than %0d packets placed", window, window));
      rxs[destination].hold = 1'b0;
      wait_delivered();
    endtask

    // Window exhaustion and credit return
    task automatic test_window();
      int source;
      int destination;
      longint beats_large;
      longint beats_small;
      source = 2;
      destination = NumTiles - 3;
      connect(source, destination, 1);
      resume();
      hold_and_count(source, destination, 1, beats_small);

      step("credit return: 100 packets through a window of 1");
      rxs[destination].stall_pct = 30;
      for (int i = 0; i < 100; i++)
      txs[source].send(make_frame(source, destination, 1 + int'(rng.below(8)), 30, 0));
      wait_delivered();
      rxs[destination].stall_pct = 0;

      // Grow the window; shrinking it is covered by the registers test
      drain();
      forget_flows();
      connect(source, destination, 16);
      resume();
      hold_and_count(source, destination, 16, beats_large);
      if (beats_large - beats_small < 8 * 13 || beats_large - beats_small > 8 * 17)
        report_error("test", $sformatf(
                     "window 16 placed %0d beats more than window 1, expected about 120",
                     beats_large - beats_small));
    endtask

    // Destination check at the transmit port and the UNROUTE log (finding S6)
    task automatic check_unroute(string what);
      logic [RegWidth-1:0] data;
      repeat (60) @(posedge clk_noc);
      reg_check(RegUnroute, RegWidth'(cld_stream_unroute()), 32'h1_ffff, {"UNROUTE after ", what});
      reg_check(RegIrqStatus, RegWidth'(cld_stream_irq_unroute()) << 1, 32'h2, {"IRQ_STATUS after ",
                                                                                 what});
    endtask

    task automatic test_bad_tdest();
      int source;
      int good;
      int node;
      int router_port;
      int neighbour_node;
      int dead;
      logic [RegWidth-1:0] data;
      source = 0;
      good = 3;
      connect(source, good, 8);
      connect(source, NumTiles, 8);
      resume();
      reg_write(RegIrqEnable, 32'h2);
      txs[source].send(make_frame(source, good, 3));
      wait_delivered();

      // Pick a live node and a port that leads to another router
      node = endpoint_node(good);
      router_port = -1;
      for (int d = 0; d < 4; d++) begin
        neighbour_node = neighbour(CFG, node, d);
        if (neighbour_node >= 0 && node_is_live[neighbour_node]) router_port = d;
      end
      dead = -1;
      for (int n = 0; n < NumNodes; n++) if (!node_is_live[n]) dead = n;

      step($sformatf("TDEST node %0d port %0d leads to another router", node, router_port));
      txs[source].send(make_raw(source, 9'((router_port << 6) | node), 4));
      txs[source].send(make_frame(source, good, 2));
      wait_delivered();
      check_unroute("a router port");
      reg_check(stream_reg(source, int'(OffsetStreamStatus)), 32'h1, 32'h3, "SSTATUS");
      if (irq !== 1'b1) report_error("test", "irq_o low with an unroutable destination logged");

      step("second discard sets overflow and keeps the first record");
      txs[source].send(make_raw(source, 9'((4 << 6) | dead), 2));
      txs[source].send(make_frame(source, good, 1));
      wait_delivered();
      check_unroute("a second discard");

      step("clear the log, the status and the interrupt");
      reg_write(RegUnroute, 32'h0);
      cld_stream_unroute_clear();
      reg_write(RegIrqStatus, 32'h2);
      cld_stream_irq_clear();
      reg_write(stream_reg(source, int'(OffsetStreamStatus)), 32'h1, 1'b1);
      drain();
      reg_write(stream_reg(source, int'(OffsetStreamStatus)), 32'h1);
      cld_stream_sstatus_clear(source, 1);
      resume();
      reg_check(RegUnroute, 32'h0, 32'h3, "UNROUTE after clear");
      reg_check(stream_reg(source, int'(OffsetStreamStatus)), 32'h0, 32'h3, "SSTATUS after clear");

      step("node outside the mesh, port 7, and a destination without a transmit context");
      txs[source].send(make_raw(source, 9'((4 << 6) | (NumNodes + 3)), 1));
      wait_delivered();
      check_unroute("a node outside the mesh");
      reg_write(RegUnroute, 32'h0);
      cld_stream_unroute_clear();
      txs[source].send(make_raw(source, 9'((7 << 6) | node), 3));
      wait_delivered();
      check_unroute("port 7");
      reg_write(RegUnroute, 32'h0);
      cld_stream_unroute_clear();
      txs[source].send(make_frame(source, NumTiles - 1, 5));
      txs[source].send(make_frame(source, NumTiles, 5));
      wait_delivered();
      check_unroute("a destination without a context");
      reg_write(RegUnroute, 32'h0);
      cld_stream_unroute_clear();

      step("a destination that no table reaches");
      drain();
      reg_write(node_reg(endpoint_node(source), OffsetTable + 12'(4 * node)), 32'h0);
      loaded_entry[endpoint_node(source)][node] = '0;
      cld_stream_set_route(endpoint_node(source), node, 0);
      resume();
      txs[source].send(make_frame(source, good, 9));
      txs[source].send(make_frame(source, NumTiles, 2));
      wait_delivered();
      check_unroute("an invalid table entry");
      reg_check(stream_reg(source, int'(OffsetStreamStatus)), 32'h1, 32'h3, "SSTATUS");

      step("restore the entry, the flow works again");
      drain();
      load_tables();
      resume();
      txs[source].send(make_frame(source, good, 9));
      wait_delivered();
      reg_check(RegRouteErr, 32'h0, 32'h1, "ROUTE_ERR");
    endtask

    // Let a sender finish its frames, or end the test, because nothing after it could run
    task automatic wait_sent(int source, int limit, string what);
      for (int i = 0; i < limit && txs[source].busy(); i++) @(posedge clk_noc);
      if (!txs[source].busy()) return;
      report_error("test", $sformatf("%s: endpoint %0d still has beats to send after %0d cycles",
                                     what, source, limit));
      diagnose();
      finish_test();
    endtask

    // Set DRAIN and wait a bounded number of reads for DRAINED, or end the test
    task automatic drain_within(int reads, string what);
      logic [RegWidth-1:0] data;
      reg_write(RegCtrl, 32'h1);
      for (int i = 0; i < reads; i++) begin
        reg_read(RegStatus, data);
        if (data[0]) begin
          step($sformatf("DRAINED read 1 on read %0d", i + 1));
          return;
        end
      end
      report_error("test", $sformatf("%s: STATUS.DRAINED still 0 after %0d reads", what, reads));
      diagnose();
      finish_test();
    endtask

    // Beats a sender places against a held receiver in one-packet frames, then delivered
    task automatic held_plateau(int source, int destination, int frames, output longint beats);
      longint start;
      longint settled;
      int packet_beats;
      packet_beats = 128 / cld_stream_endpoint_bytes(source);
      start = txs[source].beats_done;
      rxs[destination].hold = 1'b1;
      for (int i = 0; i < frames; i++)
        txs[source].send(make_frame(source, destination, packet_beats));
      repeat (3000) @(posedge clk_tile);
      settled = txs[source].beats_done;
      repeat (1000) @(posedge clk_tile);
      beats = txs[source].beats_done - start;
      if (beats != settled - start)
        report_error("test", $sformatf("endpoint %0d still moving with its receiver held", source));
      step($sformatf("endpoint %0d placed %0d packets against a held receiver", source,
                     beats / packet_beats));
      rxs[destination].hold = 1'b0;
      wait_delivered();
    endtask

    // Refused packets return their credits, so the setting can be repaired under DRAIN
    task automatic test_rx_refuse();
      int receiver;
      int second;
      int disabled;
      int shifted;
      int window;
      int next_seq;
      int gap;
      longint kept_beats;
      longint fresh_beats;
      cld_frame long_frame;
      receiver = 4;
      second = 7;
      disabled = 1;
      shifted = NumTiles + 1;
      window = 8;
      connect(disabled, receiver, window, 1'b0, 0, 1'b0);
      connect(shifted, second, window, 1'b0, 128);
      resume();

      step("two windows of packets from a source without an enabled receive context");
      for (int i = 0; i < 4; i++) txs[disabled].send(make_frame(disabled, receiver, 32));
      wait_sent(disabled, 3000, "no receive context");

      step("two windows and two packets with sequence numbers outside the receive window");
      for (int i = 0; i < 6; i++) txs[shifted].send(make_frame(shifted, second, 12));
      wait_sent(shifted, 3000, "outside the window");
      repeat (200) @(posedge clk_noc);
      reg_check(stream_reg(receiver, int'(OffsetStreamStatus)), 32'h2, 32'h3, "SSTATUS");
      reg_check(stream_reg(second, int'(OffsetStreamStatus)), 32'h2, 32'h3, "SSTATUS");
      if (rxs[receiver].beats_received != 0 || rxs[second].beats_received != 0)
        report_error("test", "a refused packet was delivered");

      step("a frame cut by a tile reset ends in an abort packet that is refused");
      gap = txs[disabled].gap_pct;
      txs[disabled].gap_pct = 80;
      long_frame = make_frame(disabled, receiver, 40);
      txs[disabled].send(long_frame);
      while (!(long_frame.started && txs[disabled].beat > 12) && !long_frame.done)
        @(posedge clk_tile);
      if (long_frame.done) report_error("test", "the long frame ended before the reset");
      tile_reset(disabled, 1'b1);
      repeat (30) @(posedge clk_tile);
      tile_reset(disabled, 1'b0);
      txs[disabled].gap_pct = gap;
      repeat (200) @(posedge clk_noc);
      if (cld_stream_tx_credits(shifted, 0) != window || !cld_stream_windows_whole())
        report_error("model", $sformatf("%0d credits predicted for the refused flow",
                                        cld_stream_tx_credits(shifted, 0)));

      step("DRAIN with every refused packet credited");
      drain_within(100, "after refused packets");
      reg_check(stream_reg(shifted, int'(OffsetStreamTxFlow)), RegWidth'(
                cld_stream_tx_flow_read(shifted, 0)), '1, "TX_FLOW of the refused flow");

      // Keep the credits of the out-of-window flow and move only its receiver
      step("repair both flows and clear SSTATUS");
      next_seq = (cld_stream_tx_flow_read(shifted, 0) >> 24) & 8'hff;
      write_rx_flow(second, 0, RegWidth'(endpoint_code(shifted)) | 32'h0000_8000 |
                    (RegWidth'(next_seq) << 16));
      write_tx_flow(disabled, 0, RegWidth'(endpoint_code(receiver)) | (RegWidth'(window) << 16));
      write_rx_flow(receiver, 0, RegWidth'(endpoint_code(disabled)) | 32'h0000_8000);
      reg_write(stream_reg(receiver, int'(OffsetStreamStatus)), 32'h2);
      cld_stream_sstatus_clear(receiver, 2);
      reg_write(stream_reg(second, int'(OffsetStreamStatus)), 32'h2);
      cld_stream_sstatus_clear(second, 2);
      reg_check(stream_reg(receiver, int'(OffsetStreamStatus)), 32'h0, 32'h3, "SSTATUS after clear");
      reg_check(stream_reg(second, int'(OffsetStreamStatus)), 32'h0, 32'h3, "SSTATUS after clear");
      resume();

      step("held receiver: the kept flow places as much as a freshly written one");
      held_plateau(shifted, second, window + 24, kept_beats);
      drain();
      write_tx_flow(shifted, 0, RegWidth'(endpoint_code(second)) | (RegWidth'(window) << 16));
      write_rx_flow(second, 0, RegWidth'(endpoint_code(shifted)) | 32'h0000_8000);
      resume();
      held_plateau(shifted, second, window + 24, fresh_beats);
      if (kept_beats != fresh_beats ||
          kept_beats < window * (128 / cld_stream_endpoint_bytes(shifted)))
        report_error("test", $sformatf("kept flow placed %0d beats, freshly written flow %0d beats",
                                       kept_beats, fresh_beats));

      step("held receiver: the rewritten flow places a whole window");
      held_plateau(disabled, receiver, window + 24, fresh_beats);
      if (fresh_beats < window * (128 / cld_stream_endpoint_bytes(disabled)))
        report_error("test", $sformatf("rewritten flow placed %0d beats", fresh_beats));

      step("every frame delivered whole");
      for (int i = 0; i < 10; i++) begin
        txs[disabled].send(make_frame(disabled, receiver, 1 + int'(rng.below(30))));
        txs[shifted].send(make_frame(shifted, second, 1 + int'(rng.below(15))));
      end
      wait_delivered();
      drain();
      check_sequences();
      reg_check(stream_reg(receiver, int'(OffsetStreamStatus)), 32'h0, 32'h3, "SSTATUS at the end");
      reg_check(stream_reg(second, int'(OffsetStreamStatus)), 32'h0, 32'h3, "SSTATUS at the end");
      resume();
    endtask

    // Offer a frame on the endpoint's own clock
    task automatic launch(int endpoint, cld_frame frame);
      if (endpoint < NumTiles) @(posedge clk_tile);
      else @(posedge clk_noc);
      txs[endpoint].send(frame);
    endtask

    // Two endpoints of one node discard frames for their TDEST at swept offsets
    task automatic unroute_sweep(int first, int second, int lowest, int highest, int rounds);
      int node;
      int dead[$];
      logic [8:0] dest[2];
      logic [RegWidth-1:0] record[2];
      logic [RegWidth-1:0] data;
      int logged[2];
      int gaps[2];
      realtime accepted[2];
      realtime delta;
      realtime closest;
      cld_frame frames[2];
      node = endpoint_node(first);
      for (int n = 0; n < NumNodes; n++) if (!node_is_live[n]) dead.push_back(n);
      for (int k = 0; k < 2; k++) begin
        dest[k] = 9'((4 << 6) | dead[k]);
        record[k] = RegWidth'(node << 2) | (RegWidth'(dest[k][5:0]) << 8) |
            (RegWidth'(dest[k][8:6]) << 14) | 32'h1;
      end
      gaps = '{txs[first].gap_pct, txs[second].gap_pct};
      txs[first].gap_pct = 0;
      txs[second].gap_pct = 0;
      logged = '{0, 0};
      closest = 1.0e9;
      reg_write(RegUnroute, 32'h0);
      cld_stream_unroute_clear();
      step($sformatf("endpoints %0d and %0d of node %0d, offsets %0d to %0d network cycles", first,
                     second, node, lowest, highest));

      for (int round = 0; round < rounds; round++) begin
        for (int offset = lowest; offset <= highest; offset++) begin
          frames[0] = make_raw(first, dest[0], 1);
          frames[1] = make_raw(second, dest[1], 1);

          // Launch both, the second one offset network cycles after the first
          repeat (round) @(posedge clk_tile);
          fork
            begin
              if (offset < 0) repeat (-offset) @(posedge clk_noc);
              launch(first, frames[0]);
              while (!frames[0].done) @(posedge clk_noc);
              accepted[0] = $realtime;
            end
            begin
              if (offset > 0) repeat (offset) @(posedge clk_noc);
              launch(second, frames[1]);
              while (!frames[1].done) @(posedge clk_noc);
              accepted[1] = $realtime;
            end
          join
          delta = accepted[1] - accepted[0];
          if (delta < 0) delta = -delta;
          if (delta < closest) closest = delta;

          // Check the log, then clear it for the next pair
          repeat (40) @(posedge clk_noc);
          reg_read(RegUnroute, data);
          if (data[1:0] != 2'b11 || (data[16:2] != record[0][16:2] &&
                                      data[16:2] != record[1][16:2]))
            report_error("test", $sformatf(
                         "offset %0d round %0d: UNROUTE %08h, expected %08h or %08h with overflow",
                         offset, round, data, record[0] | 32'h2, record[1] | 32'h2));
          else if (data[16:2] == record[0][16:2]) logged[0]++;
          else logged[1]++;
          reg_write(RegUnroute, 32'h0);
          cld_stream_unroute_clear();
        end
      end
      step($sformatf("%0d pairs: endpoint %0d logged %0d times, endpoint %0d %0d times",
                     rounds * (highest - lowest + 1), first, logged[0], second, logged[1]));
      step($sformatf("closest accepted beats of a pair %0d network cycles apart",
                     int'(closest / NocPeriod)));
      reg_check(stream_reg(first, int'(OffsetStreamStatus)), 32'h1, 32'h1, "SSTATUS");
      reg_check(stream_reg(second, int'(OffsetStreamStatus)), 32'h1, 32'h1, "SSTATUS");
      reg_check(RegIrqStatus, 32'h2, 32'h2, "IRQ_STATUS");
      txs[first].gap_pct = gaps[0];
      txs[second].gap_pct = gaps[1];
    endtask

    // A tile port and an access point of one node
    task automatic test_unroute_same_node();
      int node;
      int ap;
      ap = -1;
      for (int a = 0; a < NumAps && ap < 0; a++) begin
        if (node_tile_of[endpoint_node(NumTiles + a)] >= 0) ap = a;
      end
      node = endpoint_node(NumTiles + ap);
      resume();
      unroute_sweep(node_tile_of[node], NumTiles + ap, -8, 24, 3);
    endtask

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

    // Write and read back a table entry and SBUCKET_RATE of every endpoint at every node
    task automatic test_cfg_nodes();
      logic [RegWidth-1:0] data;
      logic [RegWidth-1:0] entry[MaxNodes];
      logic [RegWidth-1:0] rate[NumEndpoints];
      int dest[MaxNodes];
      step("write a table entry at every node and SBUCKET_RATE at every endpoint");
      for (int n = 0; n < NumNodes; n++) begin
        if (!node_is_live[n]) continue;
        dest[n] = int'(rng.below(NumNodes));
        entry[n] = rng.next();
        reg_write(node_reg(n, OffsetTable + 12'(4 * dest[n])), entry[n]);
      end
      for (int e = 0; e < NumEndpoints; e++) begin
        rate[e] = rng.next();
        reg_write(stream_reg(e, int'(OffsetStreamBucketRate)), rate[e]);
      end

      step("read every node back");
      for (int n = 0; n < NumNodes; n++) begin
        if (!node_is_live[n]) continue;
        reg_check(node_reg(n, OffsetTable + 12'(4 * dest[n])), entry[n] & 32'hfff, '1, "TABLE");
      end
      for (int e = 0; e < NumEndpoints; e++)
        reg_check(stream_reg(e, int'(OffsetStreamBucketRate)), rate[e], 32'hff, "SBUCKET_RATE");

      step("nodes under a region and past the mesh answer PSLVERR");
      for (int n = 0; n < MaxNodes; n++) begin
        if (n < NumNodes && node_is_live[n]) continue;
        reg_read(node_reg(n, OffsetTable), data, 1'b1);
        if (data != 0) report_error("apb", $sformatf("node %0d read %08h with PSLVERR", n, data));
        reg_read(node_reg(n, 12'hc00 + 12'(OffsetStreamBucketRate)), data, 1'b1);
        if (data != 0) report_error("apb", $sformatf("node %0d read %08h with PSLVERR", n, data));
      end

      step("restore the tables and rates");
      for (int n = 0; n < NumNodes; n++) begin
        if (!node_is_live[n]) continue;
        reg_write(node_reg(n, OffsetTable + 12'(4 * dest[n])), loaded_entry[n][dest[n]]);
      end
      for (int e = 0; e < NumEndpoints; e++)
        reg_write(stream_reg(e, int'(OffsetStreamBucketRate)), 32'd13);
    endtask

    `include "cld_drain_check.svh"

    // Drain with frames in flight toward the corner tiles, which DRAINED must wait for
    task automatic test_cfg_drain();
      int_queue_t corners;
      int source[4];
      int destination[4];
      corners = corner_nodes();

      // Send from each corner tile to the opposite one
      foreach (corners[i]) begin
        source[i] = node_tile_of[corners[i]];
        destination[i] = node_tile_of[corners[corners.size()-1-i]];
      end
  `ifndef CLD_SMALL
      graph_source.delete();
      graph_destination.delete();
      foreach (corners[i]) graph_flow(source[i], destination[i]);
      build_tables(1'b1);
      load_tables();
  `endif
      foreach (corners[i]) connect(source[i], destination[i], StreamDefaultWindow);
      set_delays(0, 0);
      resume();

      // Count from an empty network, because the links may hold random values before reset
      mesh_flits_in  = 0;
      mesh_flits_out = 0;
      for (int round = 0; round < 8; round++) begin
        foreach (corners[i]) begin
          for (int k = 0; k < 4; k++)
            txs[source[i]].send(make_frame(source[i], destination[i], 1 + int'(rng.below(16))));
        end

        drain_in_flight(round);
        resume();
        wait_delivered();
      end
    endtask

    // Frames to a destination under a region, from pairs of nodes whose reports first meet at each
    // level of a quad tree over the node positions, reach the UNROUTE log in one cycle
    task automatic test_cfg_reports();
      int pairs[$];
  `ifdef CLD_SMALL
      pairs = '{0, 1, 4, 2, 13, 7};
  `else
      pairs = '{0, 1, 2, 11, 8, 2, 7, 33, 12, 3};
  `endif
      resume();
      for (int i = 0; i < pairs.size(); i += 2) begin
        report_pair(pairs[i], pairs[i+1]);
        report_pair(pairs[i+1], pairs[i]);
      end
    endtask

    // Two tiles offer a frame for a node under a region in the same tile cycle
    task automatic report_pair(int issue_first, int issue_second);
      int node[2];
      int tile[2];
      int dead;
      int low;
      int polls;
      logic [8:0] dest;
      logic [RegWidth-1:0] expected;
      logic [RegWidth-1:0] data;
      cld_frame frames[2];
      node[0] = issue_first;
      node[1] = issue_second;
      low = (node[0] < node[1]) ? 0 : 1;
      dead = 0;
      while (node_is_live[dead]) dead++;
      dest = 9'((4 << 6) | dead);
      step($sformatf("nodes %0d and %0d report an unroutable destination in one cycle", node[0],
                     node[1]));
      reg_write(RegUnroute, 32'h0);
      cld_stream_unroute_clear();
      reg_write(RegIrqStatus, 32'h3);
      for (int i = 0; i < 2; i++) begin
        tile[i] = node_tile_of[node[i]];
        txs[tile[i]].gap_pct = 0;
        frames[i] = make_raw(tile[i], dest, 1);
      end
      @(posedge clk_tile);
      txs[tile[0]].send(frames[0]);
      txs[tile[1]].send(frames[1]);
      while (!frames[0].done || !frames[1].done) @(posedge clk_noc);

      // Expect the lower node logged with overflow
      expected = RegWidth'(node[low] << 2) | (RegWidth'(dest[5:0]) << 8) |
          (RegWidth'(dest[8:6]) << 14) | 32'h3;
      data = '0;
      for (polls = 0; polls < 50 && !data[0]; polls++) reg_read(RegUnroute, data);
      if (data[16:0] != expected[16:0])
        report_error("test", $sformatf("UNROUTE %08h, expected %08h", data, expected));
      reg_check(RegIrqStatus, 32'h2, 32'h2, "IRQ_STATUS");
      reg_write(RegUnroute, 32'h0);
      cld_stream_unroute_clear();
      reg_check(RegUnroute, 32'h0, '1, "UNROUTE");
      reg_write(RegIrqStatus, 32'h2);
    endtask

    // APB transfers whose setup cycle is each of the first cycles after the network reset
    task automatic test_cfg_reset_access();
      int_queue_t corners;
      int far_node;
      int source;
      int destination;
      corners = corner_nodes();
      far_node = corners[corners.size()-1];
      for (int delay = 0; delay < 10; delay++) begin
        step($sformatf("network reset, APB setup %0d cycles after its release", delay));
        network_reset(1'b1);
        repeat (4) @(posedge clk_noc);
        network_reset(1'b0);
        repeat (delay) @(posedge clk_noc);
        case (delay % 3)
          0: reg_check(RegCtrl, 32'h1, 32'h1, "CTRL");
          1: begin
            reg_write(RegPatience, 32'h7);
            reg_check(RegPatience, 32'h7, 32'hff, "PATIENCE");
          end
          default: begin
            reg_check(node_reg(far_node, 12'hc00 + 12'(OffsetStreamBucketRate)), 32'd13, 32'hff,
                      "SBUCKET_RATE");
          end
        endcase
        reg_check(node_reg(far_node, OffsetTable), 32'h0, '1, "TABLE");
      end

      step("reload the tables and carry frames after the resets");
      reg_write(RegPatience, 32'(CfgPatienceReset));
      bring_up();
      source = node_tile_of[corners[0]];
      destination = node_tile_of[far_node];
  `ifndef CLD_SMALL
      graph_source.delete();
      graph_destination.delete();
      graph_flow(source, destination);
      build_tables(1'b1);
      load_tables();
  `endif
      connect(source, destination, StreamDefaultWindow);
      resume();
      for (int k = 0; k < 4; k++) txs[source].send(make_frame(source, destination, 8));
      wait_delivered();
    endtask

    // Tile reset with packets buffered for the tile and frames half sent and half received
    task automatic test_tile_reset();
      int victim;
      int peer;
      int senders[2];
      int others[$];
      int plan_source[$];
      int plan_destination[$];
      int plan_window[$];
      int background_done;
      int cut_before;
      bit cut_expected;
      cld_frame long_frame;
      victim = 5;
      peer = 8;
      senders = '{1, NumTiles + 2};
      connect(victim, peer, 8);
      foreach (senders[i]) connect(senders[i], victim, 4);
      for (int e = 0; e < NumEndpoints; e++)
      if (e != victim && e != peer && e != senders[0] && e != senders[1]) others.push_back(e);
      plan_random(1, others, others, plan_source, plan_destination, plan_window);
      foreach (plan_source[i]) connect(plan_source[i], plan_destination[i], plan_window[i]);
      resume();
      background_done = 0;
      fork
        begin
          random_all(others, 40, 24);
          background_done = 1;
        end
      join_none

      for (int round = 0; round < 2; round++) begin
        step($sformatf("round %0d: tile %0d sends a long frame while %s", round, victim,
                       (round == 0) ? "its receiver is held" : "it receives slowly"));
        rxs[victim].hold = (round == 0);
        rxs[victim].stall_pct = 90;
        foreach (senders[i]) for (int k = 0; k < 10; k++)
        txs[senders[i]].send(make_frame(senders[i], victim, 1 + int'(rng.below(20))));
        if (round == 1) begin
          while (!rxs[victim].in_frame) @(posedge clk_tile);
        end else begin
          repeat (400) @(posedge clk_tile);
        end
        txs[victim].gap_pct = 80;
        long_frame = make_frame(victim, peer, 60);
        txs[victim].send(long_frame);
        while (!(long_frame.started && txs[victim].beat > 12) && !long_frame.done) @(posedge clk_tile);
        repeat (20) @(posedge clk_tile);

        cut_before = rxs[peer].error_frames;
        cut_expected = long_frame.started && !long_frame.done;
        if (!cut_expected) report_error("test", "the long frame ended before the reset");
        tile_reset(victim, 1'b1);
        repeat (30) @(posedge clk_tile);
        txs[victim].gap_pct = 0;
        rxs[victim].hold = 1'b0;
        rxs[victim].stall_pct = 10;
        txs[victim].send(make_frame(victim, peer, 5));
        tile_reset(victim, 1'b0);
        step("reset released, frames follow in the first cycle");
        foreach (senders[i]) for (int k = 0; k < 12; k++)
        txs[senders[i]].send(make_frame(senders[i], victim, 1 + int'(rng.below(20))));
        wait_delivered();
        if (rxs[peer].error_frames != cut_before + 1)
          report_error("test", $sformatf(
                       "the cut frame ended %0d times with TUSER at the receiver",
                       rxs[peer].error_frames - cut_before));
      end
      while (!background_done) @(posedge clk_noc);
      wait_delivered();
      step($sformatf("%0d frames cut, %0d lost in resets", cld_stream_cut(), cld_stream_lost()));
    endtask

    // Network reset with a frame half sent and a frame half received
    task automatic test_network_reset();
      int sender;
      int receiver;
      int first_tile;
      int first_ap;
      int flows[6];
      int cut_before;
      cld_frame long_frame;
      sender = 1;
      receiver = 6;
      first_tile = 3;
      first_ap = NumTiles;
      flows = '{1 * 1000 + 6, 2 * 1000 + NumTiles + 1, (NumTiles + 3) * 1000 + 7, 3 * 1000 + 6,
                NumTiles * 1000 + 4, 9 * 1000 + 6};
      foreach (flows[i]) connect(flows[i] / 1000, flows[i] % 1000, 8);
      resume();

      for (int round = 0; round < 3; round++) begin
        step($sformatf("round %0d: tile %0d sends a long frame, tile %0d receives slowly", round,
                       sender, receiver));
        txs[sender].gap_pct = 80;
        rxs[receiver].stall_pct = 85;
        long_frame = make_frame(sender, receiver, 60);
        txs[9].send(make_frame(9, receiver, 40));
        txs[sender].send(long_frame);
        txs[sender].send(make_frame(sender, receiver, 6));
        for (int k = 0; k < 6; k++) begin
          txs[2].send(make_frame(2, NumTiles + 1, 1 + int'(rng.below(20))));
          txs[NumTiles+3].send(make_frame(NumTiles + 3, 7, 1 + int'(rng.below(10))));
        end
        while (!(long_frame.started && txs[sender].beat > 12) && !long_frame.done) @(posedge clk_tile);
        repeat (100) @(posedge clk_tile);
        while (!rxs[receiver].in_frame) @(posedge clk_tile);

        cut_before = rxs[receiver].error_frames;
        network_reset(1'b1);
        repeat (20) @(posedge clk_noc);
        txs[sender].gap_pct = 0;
        rxs[receiver].stall_pct = 10;
        txs[first_ap].send(make_frame(first_ap, 4, 3));

        // Round 2 holds TVALID of the tile frame through the reset and its release
        if (round == 2) txs[first_tile].send(make_frame(first_tile, receiver, 3));
        network_reset(1'b0);
        if (round != 2) txs[first_tile].send(make_frame(first_tile, receiver, 3));
        step("reset released, frames offered in the first cycle wait for setup");
        bring_up();
        foreach (flows[i]) connect(flows[i] / 1000, flows[i] % 1000, 8);
        resume();
        wait_delivered();
        if (rxs[receiver].error_frames > cut_before + 1)
          report_error("test", $sformatf(
                       "%0d frames ended with TUSER after one reset",
                       rxs[receiver].error_frames - cut_before));
        if (rxs[receiver].in_frame) report_error("test", "the receive port left a frame open");
      end
      step($sformatf("%0d frames cut, %0d lost in resets", cld_stream_cut(), cld_stream_lost()));
    endtask

    // Table rewrite drained while stream traffic is in flight
    task automatic test_drain_rewrite();
      int sources[$];
      int plan_source[$];
      int plan_destination[$];
      int plan_window[$];
      int finished;
      longint beats_at_drained;
      logic [RegWidth-1:0] data;
      bit drained;
      for (int e = 0; e < NumEndpoints; e++) sources.push_back(e);
      plan_random(2, sources, sources, plan_source, plan_destination, plan_window);
      foreach (plan_source[i]) connect(plan_source[i], plan_destination[i], plan_window[i]);
      resume();
      finished = 0;
      fork
        begin
          random_all(sources, 30, 24);
          finished = 1;
        end
      join_none
      repeat (1500) @(posedge clk_noc);

      step("DRAIN set with traffic in flight");
      reg_write(RegCtrl, 32'h1);
      drained = 1'b0;
      for (int i = 0; i < 3000 && !drained; i++) begin
        reg_read(RegStatus, data);
        drained = data[0];
      end
      if (!drained) report_error("test", "never drained");
      repeat (200) @(posedge clk_noc);
      beats_at_drained = received_beats();
      repeat (300) @(posedge clk_noc);
      if (received_beats() != beats_at_drained)
        report_error("test", $sformatf("%0d beats delivered after DRAINED read 1",
                                       received_beats() - beats_at_drained));

      step("rewrite every table with escape-only routes");
      graph_all_pairs();
      build_tables(1'b0);
      load_tables();
      reg_check(RegStatus, 32'h1, 32'h1, "STATUS");
      resume();
      while (!finished) @(posedge clk_noc);
      wait_delivered();
    endtask

    // One flow of back-to-back 128-byte frames between tiles six hops apart
    task automatic test_bandwidth(int warmup, int window);
      int source;
      int destination;
      longint start_cycle;
      longint start_bytes;
      longint window_bytes;
      longint window_cycles;
      real rate;
      bit stop;
  `ifdef CLD_SMALL
      source = tile_at(0, 0);
      destination = tile_at(3, 3);
  `else
      source = tile_at(1, 1);
      destination = tile_at(7, 1);
      graph_source.delete();
      graph_destination.delete();
      graph_flow(source, destination);
      build_tables(1'b1);
      load_tables();
  `endif
      connect(source, destination, StreamDefaultWindow);
      resume();
      set_delays(0, 0);
      step($sformatf("tile %0d to tile %0d, %0d hops, window %0d", source, destination,
                     cld_model_shortest(endpoint_node(source), endpoint_node(destination)),
                     StreamDefaultWindow));
      stop = 1'b0;
      fork
        begin
          while (!stop) begin
            while (txs[source].queue.size() >= 4) @(posedge clk_tile);
            txs[source].send(make_frame(source, destination, 8));
          end
        end
        begin
          repeat (warmup) @(posedge clk_tile);
          start_cycle = tile_cycle;
          start_bytes = rxs[destination].bytes_received;
          repeat (window) @(posedge clk_tile);
          window_bytes = rxs[destination].bytes_received - start_bytes;
          window_cycles = tile_cycle - start_cycle;
          rate = real'(window_bytes) / real'(window_cycles);
          $display("[%0t] bandwidth: %0d bytes in %0d tile cycles, %0.2f bytes per cycle (%0.1f%%)",
                   $time, window_bytes, window_cycles, rate, 100.0 * rate / TileBytesPerCycle);
          if (rate < 0.9 * TileBytesPerCycle)
            report_error("test", "stream bandwidth below 90% of the tile port");
          stop = 1'b1;
        end
      join
      wait_delivered();
    endtask

    // Move two receive windows of one tile in mid-sequence, under DRAIN
    task automatic test_move_window();
      int receiver;
      int sources[2];
      int finished;
      receiver = tile_at(CFG.mesh_x - 1, 0);
      sources = '{0, NumTiles + 1};
      connect(sources[0], receiver, 8);
      connect(sources[1], receiver, 16);
      resume();
      finished = 0;
      fork
        begin
          random_all('{sources[0], sources[1]}, 60, 24);
          finished = 1;
        end
      join_none
      repeat (1500) @(posedge clk_noc);

      step("a window write while the flow receives is refused");
      reg_write(stream_reg(receiver, int'(OffsetStreamRxWindow)), 32'h0010_0020, 1'b1);
      reg_check(stream_reg(receiver, int'(OffsetStreamRxWindow)), 32'h0008_0000, '1, "RX_WINDOW[0]");

      step("under DRAIN both windows move and grow with their flows in mid-sequence");
      drain();
      write_rx_window(receiver, 0, 32'h0010_0020);
      write_rx_window(receiver, 1, 32'h0020_0000);
      reg_check(stream_reg(receiver, int'(OffsetStreamRxWindow)), 32'h0010_0020, '1, "RX_WINDOW[0]");
      reg_check(stream_reg(receiver, int'(OffsetStreamRxWindow) + 8), 32'h0020_0000, '1,
                "RX_WINDOW[1]");
      check_sequences();
      resume();
      while (!finished) @(posedge clk_noc);
      wait_delivered();
      drain();
      check_sequences();
      resume();
    endtask

    // Two flows from one tile: one whose receiver keeps its window closed, one at full rate
    task automatic test_flow_pass(int frames);
      int source;
      int closed;
      int open;
      int closed_window;
      int first_frames;
      longint start_cycle;
      longint start_bytes;
      longint limit;
      real rate;
      source = tile_at(0, 0);
      closed = NumTiles;
      open = tile_at(CFG.mesh_x - 1, CFG.mesh_y - 1);
      closed_window = 4;
      connect(source, closed, closed_window);
      connect(source, open, StreamDefaultWindow);
      resume();
      set_delays(0, 0);

      // An access point that takes no beat returns no credit, so one packet more than the window
      // waits at the sender
      step($sformatf("%0d one-packet frames from tile %0d to access point %0d, which takes nothing",
                     closed_window + 1, source, closed));
      rxs[closed].hold = 1'b1;
      for (int i = 0; i <= closed_window; i++) txs[source].send(make_frame(source, closed, 8));
      repeat (500) @(posedge clk_tile);

      step($sformatf("%0d back-to-back 128-byte frames from tile %0d to tile %0d", frames, source,
                     open));
      first_frames = rxs[open].frames_received;
      fork
        begin
          for (int i = 0; i < frames; i++) begin
            while (txs[source].queue.size() >= 4) @(posedge clk_tile);
            txs[source].send(make_frame(source, open, 8));
          end
        end
        begin
          limit = tile_cycle + 40 * frames + 20000;
          while (rxs[open].frames_received < first_frames + 8 && tile_cycle < limit)
            @(posedge clk_tile);
          start_cycle = tile_cycle;
          start_bytes = rxs[open].bytes_received;
          while (rxs[open].frames_received < first_frames + frames && tile_cycle < limit)
            @(posedge clk_tile);
        end
      join
      if (rxs[open].frames_received < first_frames + frames) begin
        report_error("test", $sformatf(
                     "%0d of %0d frames reached tile %0d while access point %0d held its window closed",
                     rxs[open].frames_received - first_frames, frames, open, closed));
      end else begin
        rate = real'(rxs[open].bytes_received - start_bytes) / real'(tile_cycle - start_cycle);
        step($sformatf("open flow: %0.2f bytes per tile cycle (%0.1f%% of the port) with the other flow closed",
                       rate, 100.0 * rate / TileBytesPerCycle));
        if (rate < 0.9 * TileBytesPerCycle)
          report_error("test", "open flow below 90% of the tile port while the other flow waits");
      end

      step("one more frame to the closed access point, then its port opens");
      txs[source].send(make_frame(source, closed, 8));
      repeat (200) @(posedge clk_tile);
      rxs[closed].hold = 1'b0;
      wait_delivered();
    endtask


    // ---------------------------------------------------------------------------
    // Transit traffic through the router of a receiver that holds refused packets

    bit feeding;

    // Keep a sender offering frames of one to four beats until feeding stops
    task automatic feed(int source, int destination);
      while (feeding) begin
        if (txs[source].queue.size() < 2)
          txs[source].send(make_frame(source, destination, 1 + int'(rng.below(4))));
        @(posedge clk_tile);
      end
    endtask

    // Send frames on each transit flow and time every frame from its first beat
    // taken to its last beat delivered; each transit destination takes only its own flow
    task automatic time_transit(int sources[$], int destinations[$], int frames, longint bound,
                                output longint worst, output int late);
      cld_frame sent[$];
      int flow_of[$];
      longint started_at[$];
      int next_done[$];
      int first_received[$];
      int done;
      int total;
      longint latency;
      worst = 0;
      late = 0;
      done = 0;
      total = frames * sources.size();
      foreach (sources[f]) begin
        next_done.push_back(0);
        first_received.push_back(rxs[destinations[f]].frames_received);
      end
      fork
        begin
          for (int i = 0; i < frames; i++) begin
            foreach (sources[f]) begin
              cld_frame frame;
              frame = make_frame(sources[f], destinations[f], 1 + int'(rng.below(8)));
              sent.push_back(frame);
              flow_of.push_back(f);
              started_at.push_back(-1);
              txs[sources[f]].send(frame);
            end
            repeat (2 + int'(rng.below(20))) @(posedge clk_tile);
          end
        end
        begin
          while (done < total) begin
            @(posedge clk_noc);

            // Stamp the frames whose first beat was taken
            foreach (sent[i]) begin
              if (started_at[i] < 0 && sent[i].started) started_at[i] = noc_cycle;
            end

            // Retire frames in order per flow as their destinations count them
            foreach (sources[f]) begin
              while (rxs[destinations[f]].frames_received - first_received[f] > next_done[f]) begin
                int index;
                int seen;
                index = -1;
                seen = 0;
                foreach (sent[i]) begin
                  if (flow_of[i] != f) continue;
                  if (seen == next_done[f]) begin
                    index = i;
                    break;
                  end
                  seen++;
                end
                next_done[f]++;
                done++;
                if (index < 0 || started_at[index] < 0) continue;
                latency = noc_cycle - started_at[index];
                if (latency > worst) worst = latency;
              end
            end

            // Fail a frame as soon as it passes the bound, delivered or not
            foreach (sent[i]) begin
              if (started_at[i] >= 0 && noc_cycle - started_at[i] == bound + 1) begin
                int seen;
                seen = 0;
                for (int j = 0; j < i; j++) if (flow_of[j] == flow_of[i]) seen++;
                if (seen >= next_done[flow_of[i]]) begin
                  late++;
                  if (late <= 5)
                    report_error("test", $sformatf(
                                 "transit frame %0d from endpoint %0d not delivered %0d cycles after its first beat",
                                 sent[i].serial, sources[flow_of[i]], bound));
                end
              end
            end
          end
        end
      join
    endtask

    // A receiver holds refused packets on its request VCs while a good flow and
    // transit traffic share its router
    task automatic test_transit_refused(int frames, longint bound);
      int receiver;
      int good;
      int refused_west;
      int refused_east;
      int refused_express;
      int receiver_node;
      int transit_sources[$];
      int transit_destinations[$];
      longint quiet_worst;
      longint loaded_worst;
      int late;
      receiver = tile_at(1, 0);
      receiver_node = tile_node_of[receiver];
      good = tile_at(0, 0);
      refused_west = tile_at(0, 1);
      refused_east = tile_at(3, 0);
      refused_express = tile_at(0, 2);
      transit_sources = '{tile_at(0, 3), tile_at(3, 1)};
      transit_destinations = '{tile_at(2, 0), tile_at(0, 0)};

      // Program the flows, leaving the receive contexts of the refused ones disabled
      connect(good, receiver, 16);
      connect(refused_west, receiver, 8, 1'b0, 0, 1'b0);
      connect(refused_east, receiver, 8, 1'b0, 0, 1'b0);
      connect(refused_express, receiver, 8, 1'b1, 0, 1'b0);

      // Let the express flow run near the link rate, so that its refusals can fill the express VC
      reg_write(stream_reg(refused_express, int'(OffsetStreamCtrl)), 32'h1);
      reg_write(stream_reg(refused_express, int'(OffsetStreamBucketRate)), 32'hff);
      reg_write(stream_reg(refused_express, int'(OffsetStreamBucketDepth)), 32'hf);
      foreach (transit_sources[f]) connect(transit_sources[f], transit_destinations[f], 16);
      resume();
      set_delays(0, 0);

      step($sformatf("%0d frames on each transit flow through router %0d with no refused traffic",
                     frames, receiver_node));
      time_transit(transit_sources, transit_destinations, frames, bound, quiet_worst, late);
      wait_delivered();
      step($sformatf("worst transit frame without refused traffic: %0d cycles", quiet_worst));

      step("three flows into the receiver refused, one good flow beside them");
      cld_ejection_probe_pkg::clear();
      feeding = 1'b1;
      fork
        feed(good, receiver);
        feed(refused_west, receiver);
        feed(refused_east, receiver);
        feed(refused_express, receiver);
      join_none
      repeat (2000) @(posedge clk_noc);

      step($sformatf("%0d frames on each transit flow with the refusals going on", frames));
      time_transit(transit_sources, transit_destinations, frames, bound, loaded_worst, late);
      feeding = 1'b0;
      wait_delivered();
      step($sformatf(
           "worst transit frame with refused traffic: %0d cycles, bound %0d, %0d frames late",
           loaded_worst, bound, late));
      step($sformatf(
           "ejection link of router %0d: most credits held %0d escape, %0d adaptive, %0d express; no credit left on both best-effort VCs in %0d cycles, longest run %0d",
           receiver_node, cld_ejection_probe_pkg::held_most[receiver_node][VcReqEscape],
           cld_ejection_probe_pkg::held_most[receiver_node][VcReqAdaptive],
           cld_ejection_probe_pkg::held_most[receiver_node][VcReqExpress],
           cld_ejection_probe_pkg::both_full_cycles[receiver_node],
           cld_ejection_probe_pkg::longest_full[receiver_node]));
      if (cld_ejection_probe_pkg::both_full_cycles[receiver_node] == 0)
        report_error("test", "the receiver never held every buffer of both best-effort request VCs");
      if (cld_ejection_probe_pkg::full_cycles[receiver_node][VcReqExpress] == 0)
        report_error("test", "the receiver never held every buffer of the express request VC");
      reg_check(stream_reg(receiver, int'(OffsetStreamStatus)), 32'h2, 32'h2, "SSTATUS");

      step("DRAIN with every refused packet credited");
      drain_within(100, "after refused packets");
      check_sequences();
      resume();
    endtask

    // ---------------------------------------------------------------------------
    // Main sequence

    task automatic run();
      int count;
      int gap_pct;
      int stall_pct;
      int express_pct;
      int bound;
      int sources[$];
      int plan_source[$];
      int plan_destination[$];
      int plan_window[$];
      bit adaptive;
      string tables;
      $timeformat(-9, 1, " ns", 0);
      if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1_000_000;
      if (!$value$plusargs("count=%d", count)) count = 30;
      if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 10;
      if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 10;
      if (!$value$plusargs("express=%d", express_pct)) express_pct = 20;
      if (!$value$plusargs("tables=%s", tables)) tables = "adaptive";
      if (!$value$plusargs("empty_last=%d", empty_last_pct)) empty_last_pct = 0;
      if (!$value$plusargs("bound=%d", bound)) bound = 1000;
      adaptive = (tables != "escape");
      trace = $test$plusargs("trace");
      cld_stream_trace(int'(trace));
      rng = new(seed * 104729 + 17);
      $display("[%0t] %s: seed %0d, %0d tiles, %0d access points", $time, test_name, seed, NumTiles,
               NumAps);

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
      if (cld_model_from_cfg(CFG) != 0) report_error("model", "topology rejected");
      check_topology();
      if (cld_stream_init() != NumEndpoints) report_error("model", "stream model setup failed");
  `ifdef CLD_SMALL
      graph_all_pairs();
      build_tables(adaptive);
  `else
      for (int n = 0; n < MaxNodes; n++) for (int d = 0; d < MaxNodes; d++) table_entry[n][d] = '0;
  `endif
      forget_tables();
      forget_flows();
      #1;
      for (int e = 0; e < NumEndpoints; e++) begin
        txs[e] = new(port_vif[e], e, seed);
        rxs[e] = new(port_vif[e], e, seed);
      end
      apb = new(apb_if);
      apb_if.req = '0;
      for (int e = 0; e < NumEndpoints; e++) begin
        automatic int endpoint = e;
        fork
          txs[endpoint].run();
          rxs[endpoint].run();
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
      bring_up();
      set_delays(gap_pct, stall_pct);
      if ($test$plusargs("sideband_toggle")) foreach (txs[e]) txs[e].sideband_toggle = 1'b1;

      case (test_name)
        "smoke": test_smoke();
        "frames": test_frames();
        "order_wraps": test_order_wraps(count);
        "fan_in": test_fan_in();
        "window": test_window();
        "bad_tdest": test_bad_tdest();
        "rx_refuse": test_rx_refuse();
        "unroute_same_node": test_unroute_same_node();
        "tile_reset": test_tile_reset();
        "network_reset": test_network_reset();
        "drain_rewrite": test_drain_rewrite();
        "bandwidth": test_bandwidth(3000, 8000);
        "flow_pass": test_flow_pass(count);
        "transit_refused": test_transit_refused(count, longint'(bound));
        "move_window": test_move_window();
        "cfg_nodes": test_cfg_nodes();
        "cfg_drain": test_cfg_drain();
        "cfg_reports": test_cfg_reports();
        "cfg_reset_access": test_cfg_reset_access();
        "random": begin
          for (int e = 0; e < NumEndpoints; e++) sources.push_back(e);
          plan_random(3, sources, sources, plan_source, plan_destination, plan_window);
          foreach (plan_source[i]) begin
            connect(plan_source[i], plan_destination[i], plan_window[i], rng.chance(express_pct));
          end
          for (int e = 0; e < NumEndpoints; e++) begin
            if (rng.chance(50)) reg_write(stream_reg(e, int'(OffsetStreamCtrl)), 32'h1);
          end
          resume();
          step($sformatf("%0d random frames from each endpoint on %0d flows", count,
                         plan_source.size()));
          random_all(sources, count, 64);
          wait_delivered();
        end
        default: report_error("test", $sformatf("unknown test %s", test_name));
      endcase

      wait_delivered();
      step($sformatf("%0d frames delivered, %0d discarded", cld_stream_delivered(),
                     cld_stream_discarded()));
      finish_test();
    endtask

  endclass

  cld_stream_tests tests;

  initial begin
    tests = new();
    tests.run();
  end

endmodule
