// Mesh harness for one configuration

module cld_mesh_harness
  import cld_pkg::*;
  import cld_mesh_tb_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter string NAME = "default"
);

  `include "cld_model_dpi.svh"

  localparam int Nodes = num_nodes(CFG);
  localparam int NumAps = num_aps_total(CFG);
  localparam int Tiles = num_tiles(CFG);
  localparam int Endpoints = Tiles + NumAps;
  localparam int StallLimit = 4000;
  localparam int BucketScale = 256;

  // Run settings
  bit enabled;
  string test_name;
  string tables;
  string escape_routes;
  string graph;
  int seed;
  int packet_limit;
  int rate;
  int ready;
  int patience;
  int max_length;
  int escape_share;
  int express_share;
  bit trace;
  int run_cycles;
  int warmup_cycles;
  real target;
  string load_list;
  bit instrument;
  bit express_priority;
  int age_limit;
  int stall_cycles;
  int latency_bound;
  int ap_feeders;
  string ring_shape;
  int ring_span;
  real spacing_limit;

  // Clock and reset
  logic clk;
  logic rst_n;
  longint cycle = 0;
  int errors = 0;

  // Mesh ports
  cld_flit_t [Nodes-1:0] local_in_flit;
  cld_credit_t [Nodes-1:0] local_in_credit;
  cld_flit_t [Nodes-1:0] local_out_flit;
  cld_credit_t [Nodes-1:0] local_out_credit;
  cld_flit_t [NumAps-1:0] ap_in_flit;
  cld_credit_t [NumAps-1:0] ap_in_credit;
  cld_flit_t [NumAps-1:0] ap_out_flit;
  cld_credit_t [NumAps-1:0] ap_out_credit;
  cld_cfgbus_req_t cfg_req;
  cld_cfgbus_rsp_t [Nodes-1:0] cfg_rsp;
  logic [Nodes-1:0][MaxNodes-1:0] dest_valid;
  logic [Nodes-1:0] idle;
  cld_route_err_t [Nodes-1:0] route_err;

  cld_mesh #(
      .CFG(CFG)
  ) u_mesh (
      .clk_i             (clk),
      .node_rst_ni       ({Nodes{rst_n}}),
      .local_in_flit_i   (local_in_flit),
      .local_in_credit_o (local_in_credit),
      .local_out_flit_o  (local_out_flit),
      .local_out_credit_i(local_out_credit),
      .ap_in_flit_i      (ap_in_flit),
      .ap_in_credit_o    (ap_in_credit),
      .ap_out_flit_o     (ap_out_flit),
      .ap_out_credit_i   (ap_out_credit),
      .node_cfg_req_i    ({Nodes{cfg_req}}),
      .cfg_rsp_o         (cfg_rsp),
      .dest_valid_o      (dest_valid),
      .idle_o            (idle),
      .route_err_o       (route_err)
  );

  // Link monitor, on for the express test and with +instrument
  bit monitor_on = 1'b0;

  cld_mesh_monitor #(
      .CFG(CFG)
  ) u_monitor (
      .clk_i       (clk),
      .enable_i    (monitor_on),
      .cycle_i     (cycle),
      .patience_i  (patience),
      .in_flit_i   (u_mesh.router_in_flit),
      .out_flit_i  (u_mesh.router_out_flit),
      .out_credit_i(u_mesh.router_out_credit)
  );

  // Endpoints and flows
  int endpoint_node[Endpoints];
  int endpoint_port[Endpoints];
  int flows_from[Endpoints][$];

  // Scoreboard
  cld_packet packets[$];
  int delivered_count = 0;
  longint last_progress = 0;

  // Senders
  cld_packet send_queue[Endpoints][NumVcs][$];
  int send_index[Endpoints][NumVcs];
  int credits[Endpoints][NumVcs];
  int send_turn[Endpoints];
  int bucket[Endpoints];

  // Sinks
  int sink_fill[Endpoints][NumVcs];
  int receiving[Endpoints][NumVcs];
  int receive_index[Endpoints][NumVcs];
  bit sink_hold[Endpoints];
  int sink_turn[Endpoints];

  // Traffic control and measurement
  bit engine_on = 1'b0;
  int traffic_mode = 0;
  longint window_start;
  longint window_end;
  longint window_flits = 0;
  int worst_margin;
  int express_worst_margin;
  int express_delivered = 0;
  longint overload_refused = 0;

  localparam int ModeIdle = 0;
  localparam int ModeRandom = 1;
  localparam int ModeSaturation = 2;
  localparam int ModeExpress = 3;
  localparam int ModeOpenLoop = 4;
  localparam int ModeOverload = 5;
  localparam int ModeTransit = 6;
  localparam int ModeStream = 7;

  // Open-loop measurement: creation chance per tile and cycle in millionths,
  // source backlog in flits, and a latency histogram of the window
  localparam int ChanceScale = 1_000_000;
  localparam int LatencyBins = 32768;
  int create_chance = 0;
  longint source_backlog = 0;
  longint window_created = 0;
  real backlog_sum[2];
  longint latency_count = 0;
  real latency_sum = 0.0;
  int latency_bins[LatencyBins];

  logic [31:0] random_state;

  function automatic int next_random(int range);
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return range > 0 ? int'(random_state % 32'(range)) : 0;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %s [%0d]: %s", test_name, cycle, message);
  endfunction

  function automatic bit is_tile(int endpoint);
    return endpoint < Tiles;
  endfunction

  // Read settings
  initial begin
    string selected;
    if (!$value$plusargs("cfg=%s", selected)) selected = "default";
    enabled = selected == NAME;
    if (!$value$plusargs("test=%s", test_name)) test_name = "zero_load";
    if (!$value$plusargs("tables=%s", tables)) tables = "adaptive";
    if (!$value$plusargs("escape_routes=%s", escape_routes)) escape_routes = "split";
    if (!$value$plusargs("graph=%s", graph)) graph = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("packets=%d", packet_limit)) packet_limit = 2000;
    if (!$value$plusargs("rate=%d", rate)) rate = 50;
    if (!$value$plusargs("ready=%d", ready)) ready = 100;
    if (!$value$plusargs("patience=%d", patience)) patience = int'(CfgPatienceReset);
    if (!$value$plusargs("length=%d", max_length)) max_length = 5;
    if (!$value$plusargs("escape=%d", escape_share)) escape_share = 10;
    if (!$value$plusargs("express=%d", express_share)) express_share = 10;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("warmup=%d", warmup_cycles)) warmup_cycles = 2000;
    if (!$value$plusargs("target=%f", target)) target = 0.0;
    if (!$value$plusargs("loads=%s", load_list)) load_list = "";
    if (!$value$plusargs("age_limit=%d", age_limit)) age_limit = 0;
    if (!$value$plusargs("stall=%d", stall_cycles)) stall_cycles = 2000;
    if (!$value$plusargs("bound=%d", latency_bound)) latency_bound = 200;
    if (!$value$plusargs("ap_feeders=%d", ap_feeders)) ap_feeders = 1;
    if (!$value$plusargs("ring=%s", ring_shape)) ring_shape = "block";
    if (!$value$plusargs("span=%d", ring_span)) ring_span = 2;
    if (!$value$plusargs("spacing_limit=%f", spacing_limit)) spacing_limit = 8.0;
    instrument = $test$plusargs("instrument");
    express_priority = $test$plusargs("express_priority");
    trace = $test$plusargs("trace");
    random_state = 32'(seed) * 32'd2654435761 + 32'd1;
    if (random_state == 0) random_state = 1;
  end

  // Generate the clock of the selected configuration only
  initial begin
    clk = 1'b0;
    #1;
    if (enabled) forever #1042 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Packets

  function automatic cld_packet new_packet(int src, int dst, int cls, int kind, int length);
    cld_packet packet = new();
    packet.id = packets.size();
    packet.src = src;
    packet.dst = dst;
    packet.src_node = endpoint_node[src];
    packet.src_port = endpoint_port[src];
    packet.dst_node = endpoint_node[dst];
    packet.dst_port = endpoint_port[dst];
    packet.cls = cls;
    packet.kind = kind;
    packet.length = length;
    packet.hops = cld_model_route_length(packet.src_node, packet.dst_node, cls);
    packet.create_cycle = cycle;
    packet.inject_cycle = -1;
    packet.eject_cycle = -1;
    packet.eject_vc = -1;
    packets.push_back(packet);
    send_queue[src][packet.vc()].push_back(packet);
    return packet;
  endfunction

  // Pick a flow of this source, or -1
  function automatic int pick_flow(int src);
    if (flows_from[src].size() == 0) return -1;
    return flows_from[src][next_random(flows_from[src].size())];
  endfunction

  function automatic int pending(int src, int vc);
    return send_queue[src][vc].size();
  endfunction

  // ---------------------------------------------------------------------------
  // Link engine

  function automatic cld_flit_t out_flit(int endpoint);
    if (is_tile(endpoint)) return local_out_flit[endpoint_node[endpoint]];
    return ap_out_flit[endpoint-Tiles];
  endfunction

  function automatic cld_credit_t in_credit(int endpoint);
    if (is_tile(endpoint)) return local_in_credit[endpoint_node[endpoint]];
    return ap_in_credit[endpoint-Tiles];
  endfunction

  // Check one arriving flit against the scoreboard
  function automatic void receive(int endpoint, cld_flit_t flit);
    int vc = int'(flit.vc);
    int id;
    cld_packet packet;
    cld_header_t header;

    if (vc >= NumVcs) begin
      fail($sformatf("endpoint %0d received a flit on VC %0d", endpoint, vc));
      return;
    end
    sink_fill[endpoint][vc]++;
    if (trace) begin
      $display("[%0d] endpoint %0d receives VC %0d head %0d tail %0d", cycle, endpoint, vc,
               flit.head, flit.tail);
    end
    if (sink_fill[endpoint][vc] > VcDepth) begin
      fail($sformatf("endpoint %0d VC %0d received more flits than its credits", endpoint, vc));
    end

    // Start or continue the packet on this VC
    if (flit.head) begin
      if (receiving[endpoint][vc] >= 0) begin
        fail($sformatf(
             "endpoint %0d VC %0d: head of a new packet inside packet %0d",
             endpoint,
             vc,
             receiving[endpoint][vc]
             ));
      end
      header = flit.payload[HeaderWidth-1:0];
      id = int'(header.addr);
      if (id < 0 || id >= packets.size()) begin
        fail($sformatf("endpoint %0d received unknown packet %0d", endpoint, id));
        receiving[endpoint][vc] = -1;
        return;
      end
      receiving[endpoint][vc] = id;
      receive_index[endpoint][vc] = 0;
      packet = packets[id];
      if (packet.delivered || packet.eject_cycle >= 0) begin
        fail($sformatf("packet %0d delivered twice", id));
      end
      if (packet.dst != endpoint) begin
        fail($sformatf(
             "packet %0d for endpoint %0d arrived at endpoint %0d", id, packet.dst, endpoint));
      end
      if (vc / 3 != packet.cls) begin
        fail($sformatf("packet %0d of class %0d arrived on VC %0d", id, packet.cls, vc));
      end
      if ((packet.kind == KindExpress) != (vc % 3 == KindExpress)) begin
        fail($sformatf("packet %0d of kind %0d arrived on VC %0d", id, packet.kind, vc));
      end
      packet.eject_cycle = cycle;
      packet.eject_vc = vc;
      check_latency(packet);
    end else if (receiving[endpoint][vc] < 0) begin
      fail($sformatf("endpoint %0d VC %0d: body flit without a head", endpoint, vc));
      return;
    end

    packet = packets[receiving[endpoint][vc]];
    if (flit.payload != packet.payload(receive_index[endpoint][vc])) begin
      fail($sformatf("packet %0d flit %0d payload differs", packet.id, receive_index[endpoint][vc]
           ));
    end
    if (flit.tail != (receive_index[endpoint][vc] == packet.length - 1)) begin
      fail($sformatf("packet %0d flit %0d tail mark wrong", packet.id, receive_index[endpoint][vc]
           ));
    end
    receive_index[endpoint][vc]++;
    if (flit.tail || receive_index[endpoint][vc] >= packet.length) begin
      packet.delivered = 1'b1;
      delivered_count++;
      last_progress = cycle;
      receiving[endpoint][vc] = -1;
      if (is_tile(endpoint) && cycle >= window_start && cycle < window_end) begin
        window_flits += packet.length;
        if (traffic_mode == ModeOpenLoop) record_latency(int'(cycle - packet.create_cycle));
      end
    end
  endfunction

  // Count one open-loop latency, from creation to the tail at the sink
  function automatic void record_latency(int latency);
    latency_count++;
    latency_sum += real'(latency);
    if (latency >= LatencyBins) latency = LatencyBins - 1;
    latency_bins[latency]++;
  endfunction

  // Latency below which a share of the window's packets arrived
  function automatic int latency_percentile(real share);
    longint needed = longint'($ceil(share * real'(latency_count)));
    longint seen = 0;
    for (int bin = 0; bin < LatencyBins; bin++) begin
      seen += latency_bins[bin];
      if (seen >= needed && seen > 0) return bin;
    end
    return 0;
  endfunction

  // Latency bounds: zero load and express
  function automatic void check_latency(cld_packet packet);
    int latency = int'(packet.eject_cycle - packet.inject_cycle);
    int hops;
    int margin;
    if (test_name == "zero_load" || test_name == "zero_load_express" ||
        test_name == "around_region") begin
      hops = packet.kind == KindAdaptive ? cld_model_shortest(packet.src_node, packet.dst_node) :
          packet.hops;
      margin = 3 * hops + 4 - latency;
      if (margin < worst_margin) worst_margin = margin;
      if (margin < 0) begin
        fail($sformatf(
             "packet %0d endpoint %0d to %0d over %0d hops took %0d cycles",
             packet.id,
             packet.src,
             packet.dst,
             hops,
             latency
             ));
      end
    end
    if (packet.kind == KindExpress && traffic_mode == ModeExpress) begin
      margin = 3 * packet.hops + 16 - latency;
      express_delivered++;
      if (margin < express_worst_margin) express_worst_margin = margin;
      if (margin < 0) begin
        fail($sformatf(
             "express packet %0d over %0d hops took %0d cycles", packet.id, packet.hops, latency));
      end
    end
  endfunction

  // List what is still in flight
  function automatic void report_outstanding();
    int shown = 0;
    int per_vc[NumVcs];
    foreach (per_vc[vc]) per_vc[vc] = 0;
    foreach (packets[i]) if (!packets[i].delivered) per_vc[packets[i].vc()]++;
    $display("  outstanding per VC: %0d %0d %0d %0d %0d %0d", per_vc[0], per_vc[1], per_vc[2],
             per_vc[3], per_vc[4], per_vc[5]);
    foreach (packets[i]) begin
      if (!packets[i].delivered && shown < 10) begin
        $display(
            "  packet %0d endpoint %0d (node %0d) to endpoint %0d (node %0d port %0d) VC %0d, %0d flits, injected at %0d",
            i, packets[i].src, packets[i].src_node, packets[i].dst, packets[i].dst_node,
            packets[i].dst_port, packets[i].vc(), packets[i].length, packets[i].inject_cycle);
        if (monitor_on && u_monitor.tracks.exists(i)) begin
          cld_packet_track track = u_monitor.tracks[i];
          $display("    its head is at router %0d input port %0d VC %0d since cycle %0d", track.node,
                   track.in_port, track.in_vc, track.arrive);
          u_monitor.print_input(track.node, track.in_port, track.in_vc);
        end
        shown++;
      end
    end
    for (int n = 0; n < Nodes; n++) begin
      if (node_live(CFG, n) && !idle[n]) $display("  router %0d is not idle", n);
    end
  endfunction

  // Fail the run when a packet has been in the mesh for longer than the age limit
  int first_open = 0;

  function automatic void check_ages();
    while (first_open < packets.size() && packets[first_open].delivered) first_open++;
    for (int i = first_open; i < packets.size(); i++) begin
      if (packets[i].delivered || packets[i].inject_cycle < 0) continue;
      if (cycle - packets[i].inject_cycle <= age_limit) continue;
      fail($sformatf(
           "deadlock watchdog: packet %0d from endpoint %0d to %0d injected %0d cycles ago",
           i,
           packets[i].src,
           packets[i].dst,
           cycle - packets[i].inject_cycle
           ));
      report_outstanding();
      $display("FAIL %s (%s configuration, deadlock watchdog)", test_name, NAME);
      $fatal(1, "deadlock watchdog");
    end
  endfunction

  // Choose the VC that sends this cycle, express first
  function automatic int choose_vc(int endpoint);
    for (int vc = KindExpress; vc < NumVcs; vc += 3) begin
      if (pending(endpoint, vc) > 0 && credits[endpoint][vc] > 0) return vc;
    end
    for (int step = 0; step < NumVcs; step++) begin
      int vc = (send_turn[endpoint] + step) % NumVcs;
      if (pending(endpoint, vc) > 0 && credits[endpoint][vc] > 0) begin
        send_turn[endpoint] = (vc + 1) % NumVcs;
        return vc;
      end
    end
    return -1;
  endfunction

  // Send one flit from this endpoint, if any may go
  function automatic cld_flit_t send(int endpoint);
    cld_flit_t flit = '0;
    int vc = choose_vc(endpoint);
    cld_packet packet;
    if (vc < 0) return flit;
    packet = send_queue[endpoint][vc][0];

    // Inject a head only if the router holds a request entry for it
    if (send_index[endpoint][vc] == 0) begin
      if (packet.cls == 0 && !dest_valid[endpoint_node[endpoint]][packet.dst_node]) begin
        fail($sformatf(
             "router %0d reports no entry for node %0d", endpoint_node[endpoint], packet.dst_node));
      end
      packet.inject_cycle = cycle;
    end
    flit = packet.flit(send_index[endpoint][vc]);
    if (trace) begin
      $display("[%0d] endpoint %0d sends packet %0d flit %0d on VC %0d to endpoint %0d", cycle,
               endpoint, packet.id, send_index[endpoint][vc], vc, packet.dst);
    end
    credits[endpoint][vc]--;
    send_index[endpoint][vc]++;
    if (traffic_mode == ModeOpenLoop) source_backlog--;
    if (send_index[endpoint][vc] == packet.length) begin
      void'(send_queue[endpoint][vc].pop_front());
      send_index[endpoint][vc] = 0;
    end
    return flit;
  endfunction

  // Free one buffered flit at this sink and return its credit
  function automatic cld_credit_t drain_sink(int endpoint);
    cld_credit_t credit = '0;
    if (sink_hold[endpoint] || next_random(100) >= ready) return credit;
    for (int step = 0; step < NumVcs; step++) begin
      int vc = (sink_turn[endpoint] + step) % NumVcs;
      if (sink_fill[endpoint][vc] > 0) begin
        sink_fill[endpoint][vc]--;
        sink_turn[endpoint] = (vc + 1) % NumVcs;
        credit.valid = 1'b1;
        credit.vc = cld_vc_t'(vc);
        return credit;
      end
    end
    return credit;
  endfunction

  // Offer new packets for this cycle
  function automatic void generate_traffic();
    for (int src = 0; src < Endpoints; src++) begin
      int flow;
      int kind;
      case (traffic_mode)
        ModeRandom: begin
          if (packets.size() >= packet_limit || next_random(1000) >= rate) continue;
          flow = pick_flow(src);
          if (flow < 0) continue;
          kind = next_random(100) < express_share ? KindExpress :
              next_random(100) < escape_share ? KindEscape : KindAdaptive;
          void'(new_packet(
              src,
              cld_model_flow_destination(
                  flow
              ),
              cld_model_flow_class(
                  flow
              ),
              kind,
              kind == KindExpress ? 1 : 1 + next_random(
                  max_length)
          ));
        end
        ModeOverload: begin
          int cls;
          if (next_random(1000) >= rate) continue;
          flow = pick_flow(src);
          if (flow < 0) continue;
          cls  = cld_model_flow_class(flow);
          kind = next_random(100) < escape_share ? KindEscape : KindAdaptive;
          if (pending(src, cls * 3 + kind) >= 2) begin
            overload_refused++;
            continue;
          end
          void'(new_packet(src, cld_model_flow_destination(flow), cls, kind, 1 + next_random(
                           max_length)));
        end
        ModeSaturation: begin
          if (!is_tile(src)) continue;
          for (int cls = 0; cls < 2; cls++) begin
            int dst;
            if (pending(src, cls * 3 + KindAdaptive) >= 2) continue;
            do dst = next_random(Tiles); while (dst == src);
            void'(new_packet(src, dst, cls, KindAdaptive, max_length));
          end
        end
        ModeOpenLoop: begin
          int dst;
          int cls;
          if (!is_tile(src) || next_random(ChanceScale) >= create_chance) continue;
          do dst = next_random(Tiles); while (dst == src);
          cls = next_random(2);
          void'(new_packet(src, dst, cls, KindAdaptive, max_length));
          source_backlog += max_length;
          if (cycle >= window_start && cycle < window_end) window_created += max_length;
        end
        ModeExpress: begin
          int dst;
          int cls = is_tile(src) ? 0 : 1;

          // Keep best-effort traffic backlogged, half of the tile requests to access points
          if (pending(src, cls * 3 + KindAdaptive) < 2) begin
            if (!is_tile(src) || next_random(2) == 0) dst = next_random(Tiles);
            else dst = Tiles + next_random(NumAps);
            if (dst != src) void'(new_packet(src, dst, cls, KindAdaptive, max_length));
          end

          // Regulate express with a token bucket
          bucket[src] += express_share;
          if (bucket[src] > 4 * BucketScale) bucket[src] = 4 * BucketScale;
          if (bucket[src] >= BucketScale && pending(src, cls * 3 + KindExpress) == 0) begin
            flow = pick_flow(src);
            if (flow >= 0 && cld_model_flow_class(flow) == cls) begin
              bucket[src] -= BucketScale;
              void'(new_packet(src, cld_model_flow_destination(flow), cls, KindExpress, 1));
            end
          end
        end
        default: ;
      endcase
    end
  endfunction

  always @(posedge clk) begin
    cld_flit_t   flit;
    cld_credit_t credit;
    if (engine_on) begin

      // Collect flits, credits and route errors
      for (int e = 0; e < Endpoints; e++) begin
        flit   = out_flit(e);
        credit = in_credit(e);
        if (flit.valid) receive(e, flit);
        if (credit.valid) begin
          if (int'(credit.vc) >= NumVcs || credits[e][credit.vc] >= VcDepth) begin
            fail($sformatf(
                 "endpoint %0d got a credit beyond the buffer depth on VC %0d", e, credit.vc));
          end else begin
            credits[e][credit.vc]++;
          end
          if (trace) $display("[%0d] endpoint %0d gets a credit on VC %0d", cycle, e, credit.vc);
        end
        if (credit.report != '0) begin
          fail($sformatf("endpoint %0d got allocation reports %b from its router", e, credit.report
               ));
        end
      end
      for (int n = 0; n < Nodes; n++) begin
        if (route_err[n].valid) begin
          fail($sformatf(
               "router %0d reports a route error, input port %0d, node %0d port %0d",
               route_err[n].node,
               route_err[n].in_port,
               route_err[n].dst.node,
               route_err[n].dst.port
               ));
        end
      end

      // Offer traffic, send flits and free sink buffers
      generate_traffic();
      for (int e = 0; e < Endpoints; e++) begin
        flit   = send(e);
        credit = drain_sink(e);
        if (is_tile(e)) begin
          local_in_flit[endpoint_node[e]] <= flit;
          local_out_credit[endpoint_node[e]] <= credit;
        end else begin
          ap_in_flit[e-Tiles] <= flit;
          ap_out_credit[e-Tiles] <= credit;
        end
      end

      // Stop a run in which a packet stays in the mesh too long
      if (age_limit > 0 && cycle % 256 == 0) check_ages();

      // Stop a stalled network
      if (delivered_count < packets.size() && cycle - last_progress > StallLimit) begin
        fail($sformatf(
             "no packet delivered for %0d cycles, %0d outstanding",
             StallLimit,
             packets.size() - delivered_count
             ));
        report_outstanding();
        $display("FAIL %s (%s configuration, stalled)", test_name, NAME);
        $fatal(1, "stalled");
      end
    end else begin
      local_in_flit <= '0;
      local_out_credit <= '0;
      ap_in_flit <= '0;
      ap_out_credit <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration bus

  // Adaptive masks that a test narrows, by router and destination
  int mask_override[int];

  function automatic int route_mask(int node, int dest);
    if (mask_override.exists(node * MaxNodes + dest)) return mask_override[node*MaxNodes+dest];
    return cld_model_adaptive_mask(node, dest);
  endfunction

  // Take the model's entry with a narrowed adaptive mask where a test set one
  function automatic int table_entry(int node, int dest);
    cld_table_entry_t entry = cld_table_entry_t'(cld_model_table_entry(node, dest));
    entry.adaptive = NumDirs'(route_mask(node, dest));
    return int'(entry);
  endfunction

  // Check the answers in the cycle after a request reached the routers
  function automatic void check_answer(input int node, input int offset, input bit write,
                                       input logic [31:0] expected);
    for (int n = 0; n < Nodes; n++) begin
      if (n == node && (!cfg_rsp[n].ack || cfg_rsp[n].err)) begin
        fail($sformatf(
             "node %0d answered offset 0x%03x with ack %0d err %0d",
             n,
             offset,
             cfg_rsp[n].ack,
             cfg_rsp[n].err
             ));
      end
      if (n != node && cfg_rsp[n] != '0) begin
        fail($sformatf("node %0d answered an access to node %0d", n, node));
      end
    end
    if (write) return;
    if (cfg_rsp[node].rdata != expected) begin
      fail($sformatf(
           "router %0d entry %0d reads 0x%03x, expected 0x%03x",
           node,
           offset / 4,
           cfg_rsp[node].rdata,
           expected
           ));
    end
    if (dest_valid[node][offset/4] != expected[0]) begin
      fail($sformatf(
           "router %0d exports request valid %0d for node %0d, expected %0d",
           node,
           dest_valid[node][offset/4],
           offset / 4,
           expected[0]
           ));
    end
  endfunction

  // Write or read every table entry, one access per cycle. The answer to a
  // request is checked two edges after the edge that drove it, so three
  // accesses are in flight at once.
  task automatic table_sweep(input bit write);
    int node_list[$];
    int dest_list[$];
    int total;

    // Walk the entries in one loop, which Verilator does not unroll
    for (int index = 0; index < Nodes * Nodes; index++) begin
      if (!node_live(CFG, index / Nodes)) continue;
      node_list.push_back(index / Nodes);
      dest_list.push_back(index % Nodes);
    end
    total = node_list.size();

    for (int i = 0; i < total + 2; i++) begin
      @(posedge clk);
      if (i >= 2) begin
        int node = node_list[i-2];
        int dest = dest_list[i-2];
        check_answer(node, 4 * dest, write, 32'(table_entry(node, dest)));
      end
      if (i < total) begin
        cfg_req.valid  <= 1'b1;
        cfg_req.write  <= write;
        cfg_req.node   <= cld_node_t'(node_list[i]);
        cfg_req.offset <= CfgOffsetWidth'(4 * dest_list[i]);
        cfg_req.wdata  <= write ? 32'(table_entry(node_list[i], dest_list[i])) : '0;
      end else begin
        cfg_req.valid <= 1'b0;
        cfg_req.write <= 1'b0;
        cfg_req.wdata <= '0;
      end
    end
  endtask

  task automatic load_tables();
    $display("%s: loading tables into %0d routers", test_name, Tiles);
    table_sweep(1'b1);

    // Read every entry back and compare the exported valid bits
    $display("%s: reading tables back", test_name);
    table_sweep(1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequences

  task automatic wait_delivered(input int limit);
    int waited = 0;
    while (delivered_count < packets.size() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (delivered_count < packets.size()) begin
      fail($sformatf(
           "%0d packets still outstanding after %0d cycles", packets.size() - delivered_count, limit
           ));
      if (errors <= 3) report_outstanding();
    end
  endtask

  // Routers that a packet of this class and kind can reach on its way to a
  // node. An adaptive head in an empty network always finds a port of a
  // non-empty mask, so it leaves the mask only where the mask is empty, and
  // from then on it follows the escape ports of its class. Escape and express
  // packets follow those escape ports only.
  function automatic logic [MaxNodes-1:0] route_routers(int src_node, int dst_node, int cls,
                                                        int kind);
    logic [MaxNodes-1:0] reached = '0;
    int frontier[$];
    bit on_escape[$];
    reached[src_node] = 1'b1;
    frontier.push_back(src_node);
    on_escape.push_back(kind != KindAdaptive);
    while (frontier.size() > 0) begin
      int node = frontier.pop_front();
      bit escape = on_escape.pop_front();
      int ports = 0;
      int escape_port;
      if (node == dst_node) continue;
      if (!escape) ports = cld_model_adaptive_mask(node, dst_node);
      if (ports == 0) begin
        escape = 1'b1;
        escape_port = cld_model_escape_port(node, dst_node, cls);
        if (escape_port >= 0 && escape_port < NumDirs) ports = 1 << escape_port;
      end
      for (int dir = 0; dir < NumDirs; dir++) begin
        int next_node = cld_model_neighbour(node, dir);
        if (!ports[dir] || next_node < 0 || reached[next_node]) continue;
        reached[next_node] = 1'b1;
        frontier.push_back(next_node);
        on_escape.push_back(escape);
      end
    end
    return reached;
  endfunction

  // Single-flit routes waiting for send_routes
  int route_src [$];
  int route_dst [$];
  int route_cls [$];
  int route_kind[$];

  // Queue one single-flit route
  function automatic void add_route(int src, int dst, int cls, int kind);
    route_src.push_back(src);
    route_dst.push_back(dst);
    route_cls.push_back(cls);
    route_kind.push_back(kind);
  endfunction

  // Send the listed routes at zero load. A route starts, in list order, once
  // none of the routers it can reach is in use by another route. Its routers
  // are in use from then until two cycles after its packet arrives, as in a
  // sweep of one packet at a time. Routes that share no router share no
  // link, buffer or credit, so each packet still crosses an empty part of
  // the network.
  task automatic send_routes();
    localparam int Gap = 2;
    localparam int Limit = 200;
    int total = route_src.size();
    int sent = 0;
    int next_report = 500;
    longint step = 0;
    logic [MaxNodes-1:0] busy = '0;
    logic [MaxNodes-1:0] routers[$];
    int waiting[$];
    cld_packet flight[$];
    int flight_route[$];
    longint flight_start[$];
    longint flight_end[$];
    bit released = 1'b1;

    foreach (route_src[i]) begin
      int src_node = endpoint_node[route_src[i]];
      int dst_node = endpoint_node[route_dst[i]];
      routers.push_back(route_routers(src_node, dst_node, route_cls[i], route_kind[i]));
      waiting.push_back(i);
    end

    while ((waiting.size() > 0 || flight.size() > 0) && errors < 20) begin

      // Free the routers of finished routes
      for (int f = 0; f < flight.size(); f++) begin
        if (flight_end[f] < 0 && flight[f].delivered) flight_end[f] = step + Gap;
        if (flight_end[f] < 0 && step - flight_start[f] > Limit) begin
          fail($sformatf(
               "packet %0d from endpoint %0d to %0d still outstanding after %0d cycles",
               flight[f].id,
               flight[f].src,
               flight[f].dst,
               Limit
               ));
          if (errors <= 3) report_outstanding();
          flight_end[f] = step;
        end
        if (flight_end[f] >= 0 && flight_end[f] <= step) begin
          busy &= ~routers[flight_route[f]];
          flight.delete(f);
          flight_route.delete(f);
          flight_start.delete(f);
          flight_end.delete(f);
          released = 1'b1;
          f--;
        end
      end

      // Start every waiting route whose routers are free
      if (released) begin
        int still_waiting[$];
        foreach (waiting[w]) begin
          int r = waiting[w];
          if ((routers[r] & busy) == '0) begin
            cld_packet packet;
            busy |= routers[r];
            packet = new_packet(route_src[r], route_dst[r], route_cls[r], route_kind[r], 1);
            flight.push_back(packet);
            flight_route.push_back(r);
            flight_start.push_back(step);
            flight_end.push_back(-1);
            sent++;
          end else begin
            still_waiting.push_back(r);
          end
        end
        waiting  = still_waiting;
        released = 1'b0;
      end

      if (sent >= next_report) begin
        $display("%s: %0d of %0d routes started", test_name, sent, total);
        next_report += 500;
      end
      @(posedge clk);
      step++;
    end
    route_src.delete();
    route_dst.delete();
    route_cls.delete();
    route_kind.delete();
    $display("%s: %0d routes sent in %0d cycles", test_name, sent, step);
  endtask

  task automatic run_zero_load();
    int kind = tables == "escape" ? KindEscape : KindAdaptive;
    if (test_name == "zero_load_express") kind = KindExpress;

    // Walk the endpoint pairs in one loop, which Verilator does not unroll. A
    // tile pair runs in both classes, because each class has its own escape
    // routes.
    for (int pair = 0; pair < Endpoints * Endpoints; pair++) begin
      int src = pair / Endpoints;
      int dst = pair % Endpoints;
      if (src == dst || !is_tile(src) && !is_tile(dst)) continue;
      add_route(src, dst, is_tile(src) ? 0 : 1, kind);
      if (is_tile(src) && is_tile(dst)) add_route(src, dst, 1, kind);
    end
    send_routes();
    $display("%s: %0d routes, worst margin to 3h+4 is %0d cycles", test_name, packets.size(),
             worst_margin);
  endtask

  // Routes whose straight line crosses a region
  task automatic run_around_region();
    int found = 0;
    for (int pair = 0; pair < Endpoints * Endpoints; pair++) begin
      int src = pair / Endpoints;
      int dst = pair % Endpoints;
      int sn = endpoint_node[src];
      int dn = endpoint_node[dst];
      int x = node_x(CFG, sn);
      bit crosses = 1'b0;
      if (src == dst || x != node_x(CFG, dn) || (!is_tile(src) && !is_tile(dst))) continue;
      for (int y = 0; y < int'(CFG.mesh_y); y++) begin
        if (y > node_y(
                CFG, sn
            ) && y < node_y(
                CFG, dn
            ) || y < node_y(
                CFG, sn
            ) && y > node_y(
                CFG, dn
            )) begin
          if (region_at(CFG, x, y) >= 0) crosses = 1'b1;
        end
      end
      if (!crosses) continue;
      found++;
      add_route(src, dst, is_tile(src) ? 0 : 1, KindAdaptive);
      add_route(src, dst, is_tile(src) ? 0 : 1, KindEscape);
    end
    send_routes();
    if (found == 0) fail("no route in this configuration crosses a region");
    $display("%s: %0d routes around regions, worst margin to 3h+4 is %0d cycles", test_name, found,
             worst_margin);
  endtask

  // Block an adaptive link beside a region and expect a later packet of one
  // class to escape around it. The search prefers a corner where the two
  // classes leave on different escape ports, so the probe must take its own.
  task automatic corner_fallback_round(int cls);
    int corner = -1;
    int port = -1;
    int target_node = -1;
    int next_node;
    int feeder;
    cld_packet probe;
    for (int pass = 0; pass < 2 && corner < 0; pass++) begin
      for (int c = 0; c < Nodes && corner < 0; c++) begin
        if (!node_live(CFG, c) || cld_model_port_region(c) == 0) continue;
        for (int p = 0; p < NumDirs && corner < 0; p++) begin
          next_node = cld_model_neighbour(c, p);
          feeder = cld_model_neighbour(c, (p + 2) % NumDirs);
          if (next_node < 0 || feeder < 0 || !node_live(CFG, next_node) || !node_live(CFG, feeder))
            continue;
          for (int d = 0; d < Nodes && corner < 0; d++) begin
            int escape_port = cld_model_escape_port(c, d, cls);
            int other_port = cld_model_escape_port(c, d, 1 - cls);
            if (!node_live(CFG, d) || d == c || cld_model_adaptive_mask(c, d) != 1 << p) continue;
            if (escape_port == p || escape_port >= NumDirs) continue;
            if (pass == 0 && escape_port == other_port) continue;
            corner = c;
            port = p;
            target_node = d;
          end
        end
      end
    end
    if (corner < 0) begin
      fail($sformatf("no region corner where the adaptive and class %0d escape ports differ", cls));
      return;
    end
    next_node = cld_model_neighbour(corner, port);
    feeder = cld_model_neighbour(corner, (port + 2) % NumDirs);
    $display("%s: class %0d, corner router %0d, adaptive port %0d blocked at router %0d",
             test_name, cls, corner, port, next_node);
    $display("%s: probe to node %0d, request escape port %0d, response escape port %0d",
             test_name, target_node, cld_model_escape_port(corner, target_node, 0),
             cld_model_escape_port(corner, target_node, 1));

    // Fill the adaptive channel of the class towards the held tile
    sink_hold[node_tile(CFG, next_node)] = 1'b1;
    repeat (2) begin
      void'(new_packet(node_tile(CFG, feeder), node_tile(CFG, next_node), cls, KindAdaptive, 5));
    end
    repeat (40) @(posedge clk);

    // Send the probe, which may only take the escape port
    probe = new_packet(node_tile(CFG, corner), node_tile(CFG, target_node), cls, KindAdaptive, 1);
    repeat (200) begin
      @(posedge clk);
      if (probe.delivered) break;
    end
    if (!probe.delivered) fail($sformatf("class %0d probe did not fall back to the escape port", cls));
    else
      $display("%s: class %0d probe delivered in %0d cycles", test_name, cls,
               probe.eject_cycle - probe.inject_cycle);
    sink_hold[node_tile(CFG, next_node)] = 1'b0;
    wait_delivered(2000);
  endtask

  task automatic run_corner_fallback();
    for (int cls = 0; cls < NumClasses; cls++) corner_fallback_round(cls);
  endtask

  // ---------------------------------------------------------------------------
  // Adaptive VC reuse

  // Routers of the ring test, in the order its packets travel
  int ring[$];

  // Port of a router that leads to a neighbouring router, or -1
  function automatic int port_towards(int node, int next_node);
    for (int dir = 0; dir < NumDirs; dir++) begin
      if (cld_model_neighbour(node, dir) == next_node) return dir;
    end
    return -1;
  endfunction

  function automatic bit live(int x, int y);
    return x >= 0 && y >= 0 && x < int'(CFG.mesh_x) && y < int'(CFG.mesh_y) &&
        region_at(CFG, x, y) < 0;
  endfunction

  // Take the 2x2 block at (5,5) in an 8x8 mesh, or with +ring=region or in
  // a smaller mesh the ring of routers around the first region, walked
  // counter-clockwise
  function automatic void find_ring();
    int x0;
    int y0;
    int x1;
    int y1;
    ring.delete();
    if (CFG.mesh_x == 8 && CFG.mesh_y == 8 && ring_shape != "region") begin
      x0 = 5;
      y0 = 5;
      x1 = 6;
      y1 = 6;
    end else begin
      x0 = int'(CFG.regions[0].x0) - 1;
      y0 = int'(CFG.regions[0].y0) - 1;
      x1 = int'(CFG.regions[0].x0 + CFG.regions[0].width);
      y1 = int'(CFG.regions[0].y0 + CFG.regions[0].height);
    end
    for (int x = x0; x < x1; x++) ring.push_back(y0 * CFG.mesh_x + x);
    for (int y = y0; y < y1; y++) ring.push_back(y * CFG.mesh_x + x1);
    for (int x = x1; x > x0; x--) ring.push_back(y1 * CFG.mesh_x + x);
    for (int y = y1; y > y0; y--) ring.push_back(y * CFG.mesh_x + x0);
    foreach (ring[k]) begin
      if (!live(node_x(CFG, ring[k]), node_y(CFG, ring[k]))) begin
        fail($sformatf("ring router %0d is not live", ring[k]));
        ring.delete();
        return;
      end
    end
  endfunction

  // Narrow the masks so that every packet of the ring, from router k to
  // router k+span, goes along the ring. Each narrowed mask keeps one port of
  // the model's mask, so the tables stay valid and deadlock free.
  function automatic void prepare_ring();
    int count;
    find_ring();
    count = ring.size();
    for (int k = 0; k < count; k++) begin
      int last = ring[(k+ring_span)%count];
      for (int hop = 0; hop < ring_span; hop++) begin
        int here = ring[(k+hop)%count];
        int port = port_towards(here, ring[(k+hop+1)%count]);
        int mask = cld_model_adaptive_mask(here, last);
        if (port < 0 || !mask[port]) begin
          fail($sformatf("ring hop from router %0d towards router %0d is not in the adaptive mask",
                         here, last));
          continue;
        end
        mask_override[here*MaxNodes+last] = 1 << port;
      end
    end
  endfunction

  // Send packets from every ring router to the router +span ahead, all at once,
  // and expect them to drain. A length of 0 draws 1 to 5 flits, and class 2
  // alternates the classes.
  task automatic ring_round(input string title, input int per_router, input int length,
                            input int cls, input int hold);
    int count = ring.size();
    int first = packets.size();
    int fell = 0;
    longint start = cycle;
    $display("%s: %s", test_name, title);
    if (hold > 0) foreach (ring[k]) sink_hold[node_tile(CFG, ring[k])] = 1'b1;
    for (int i = 0; i < per_router; i++) begin
      for (int k = 0; k < count; k++) begin
        void'(new_packet(node_tile(CFG, ring[k]), node_tile(CFG, ring[(k+ring_span)%count]),
                         cls == 2 ? (i + k) % 2 : cls, KindAdaptive,
                         length > 0 ? length : 1 + next_random(max_length)));
      end
    end
    if (hold > 0) begin
      repeat (hold) @(posedge clk);
      foreach (ring[k]) sink_hold[node_tile(CFG, ring[k])] = 1'b0;
    end
    wait_delivered(3000);
    for (int i = first; i < packets.size(); i++) begin
      if (packets[i].eject_vc % 3 == KindEscape) fell++;
    end
    $display("%s:   %0d packets drained in %0d cycles, %0d of them fell back to escape", test_name,
             packets.size() - first, cycle - start, fell);
  endtask

  // Rebuild the ring of design review R1. Four packets lock a ring of four
  // buffers only if they hold sixteen flits between them, so the rounds send
  // four-flit packets as well as shorter, five-flit and mixed ones. With
  // +span=3 every packet crosses three ring links, the deadlock that the
  // Murphi model finds for reuse right after a tail.
  task automatic run_ring();
    string names = "";
    if (ring.size() < 4) begin
      fail("no ring of routers in this configuration");
      return;
    end
    foreach (ring[k]) names = {names, $sformatf(" (%0d,%0d)", node_x(CFG, ring[k]), node_y(CFG, ring[k]))};
    $display("%s: ring of %0d routers:%s, each packet crossing %0d ring links", test_name,
             ring.size(), names, ring_span);
    ring_round("one two-flit request per router", 1, 2, 0, 0);
    ring_round("one four-flit request per router", 1, 4, 0, 0);
    ring_round("one five-flit request per router", 1, 5, 0, 0);
    ring_round("one four-flit response per router", 1, 4, 1, 0);
    ring_round("eight four-flit packets per router, sinks held for 200 cycles", 8, 4, 2, 200);
    ring_round("eight five-flit packets per router, sinks held for 200 cycles", 8, 5, 2, 200);
    ring_round("sixteen packets of 1 to 5 flits per router", 16, 0, 2, 0);
    $display("%s: %0d packets delivered", test_name, delivered_count);
  endtask

  // Hold the sink of one access point and send transit packets through its
  // router. A request to the access point from the feeding router holds the
  // adaptive VC into the access-point router with its tail, and the transit
  // packets must go around it within the latency bound.
  task automatic run_stalled();
    int ap_endpoint = -1;
    int node = -1;
    int ap_dir = -1;
    int feed_dir = -1;
    int feeder = -1;
    int sources[$];
    int sinks[$];
    int pair_src[$];
    int pair_dst[$];
    cld_packet blockers[$];
    cld_packet transit[$];
    int worst = 0;
    int late = 0;
    int fell = 0;
    longint stall_end;

    // Pick the access point, (3,5) south in the default configuration
    for (int a = 0; a < NumAps && ap_endpoint < 0; a++) begin
      int n = endpoint_node[Tiles+a];
      int d = endpoint_port[Tiles+a];
      for (int side = 1; side <= 3 && ap_endpoint < 0; side += 2) begin
        int f = cld_model_neighbour(n, (d + side) % NumDirs);
        int e = cld_model_neighbour(n, (d + side + 2) % NumDirs);
        if (f < 0 || e < 0 || !node_live(CFG, f) || !node_live(CFG, e)) continue;
        if (CFG.mesh_x == 8 && !(node_x(CFG, n) == 3 && node_y(CFG, n) == 5)) continue;
        ap_endpoint = Tiles + a;
        node = n;
        ap_dir = d;
        feeder = f;
        feed_dir = (d + side + 2) % NumDirs;
      end
    end
    if (ap_endpoint < 0) begin
      fail("no access point with live routers on both sides");
      return;
    end

    // Transit pairs from the feeding side to the far side whose adaptive hop
    // from the feeding router goes through the access-point router
    begin
      int n = feeder;
      while (sources.size() < 2 && n >= 0 && node_live(CFG, n)) begin
        sources.push_back(n);
        n = cld_model_neighbour(n, (feed_dir + 2) % NumDirs);
      end
      n = cld_model_neighbour(node, feed_dir);
      while (sinks.size() < 3 && n >= 0 && node_live(CFG, n)) begin
        sinks.push_back(n);
        n = cld_model_neighbour(n, feed_dir);
      end
    end
    foreach (sources[s]) begin
      foreach (sinks[d]) begin
        if (route_mask(feeder, sinks[d]) != 1 << feed_dir) continue;
        pair_src.push_back(node_tile(CFG, sources[s]));
        pair_dst.push_back(node_tile(CFG, sinks[d]));
      end
    end
    if (route_mask(feeder, node) != 1 << feed_dir || pair_src.size() < 2) begin
      fail("the feeding router does not route through the access-point router");
      return;
    end
    $display(
        "%s: access point %0d at router (%0d,%0d) port %0d held, fed from (%0d,%0d), %0d transit pairs",
        test_name, ap_endpoint - Tiles, node_x(CFG, node), node_y(CFG, node), ap_dir, node_x(
        CFG, feeder), node_y(CFG, feeder), pair_src.size());

    // Stall the access point behind requests from the feeding router and its own tile
    sink_hold[ap_endpoint] = 1'b1;
    for (int i = 0; i < ap_feeders; i++) begin
      blockers.push_back(new_packet(node_tile(CFG, feeder), ap_endpoint, 0, KindAdaptive, 5));
    end
    repeat (2) blockers.push_back(new_packet(node_tile(CFG, node), ap_endpoint, 0, KindAdaptive, 5));
    repeat (60) @(posedge clk);

    // Send transit traffic of both classes while the access point stays stalled
    stall_end = cycle + stall_cycles;
    while (cycle < stall_end && errors < 20) begin
      @(posedge clk);
      if (cycle + 2 * latency_bound >= stall_end) continue;
      foreach (pair_src[i]) begin
        int cls;
        int kind;
        if (next_random(1000) >= rate) continue;
        cls = next_random(2);
        kind = next_random(100) < escape_share ? KindEscape : KindAdaptive;
        if (pending(pair_src[i], cls * 3 + kind) >= 2) continue;
        transit.push_back(new_packet(pair_src[i], pair_dst[i], cls, kind, 1 + next_random(
                                     max_length)));
      end
    end

    // Every transit packet must have arrived within the bound
    foreach (transit[i]) begin
      int latency = int'(transit[i].eject_cycle - transit[i].inject_cycle);
      if (!transit[i].delivered) latency = int'(cycle - transit[i].inject_cycle);
      if (transit[i].inject_cycle < 0) latency = int'(cycle - transit[i].create_cycle);
      if (latency > worst) worst = latency;
      if (!transit[i].delivered || latency > latency_bound) late++;
      if (transit[i].kind == KindAdaptive && transit[i].eject_vc % 3 == KindEscape) fell++;
    end
    $display(
        "%s: %0d transit packets during a stall of %0d cycles, worst latency %0d cycles (bound %0d), %0d fell back to escape",
        test_name, transit.size(), stall_cycles, worst, latency_bound, fell);
    if (transit.size() < 20) fail($sformatf("only %0d transit packets were sent", transit.size()));
    if (late > 0) fail($sformatf("%0d transit packets late or stuck behind the access point", late));
    if (blockers[0].delivered) fail("the held access point took a whole five-flit packet");

    // Release the access point and let everything drain
    sink_hold[ap_endpoint] = 1'b0;
    last_progress = cycle;
    wait_delivered(5000);
  endtask

  // Stream packets of +length flits from router U through D to E on the
  // request adaptive VC and measure how often U grants that VC
  task automatic run_spacing();
    int u = -1;
    int source;
    int target;
    longint window_open;
    longint window_close;
    longint first_head = -1;
    longint last_head = -1;
    int adaptive_heads = 0;
    int escape_heads = 0;
    int flits = 0;
    int widest = 0;
    real spacing;

    // Take the first row with three live routers in a line
    for (int y = int'(CFG.mesh_y) - 1; y >= 0 && u < 0; y--) begin
      for (int x = 0; x + 2 < int'(CFG.mesh_x) && u < 0; x++) begin
        if (live(x, y) && live(x + 1, y) && live(x + 2, y)) u = y * CFG.mesh_x + x;
      end
    end
    if (u < 0) begin
      fail("no three routers in a line");
      return;
    end
    source = node_tile(CFG, u);
    target = node_tile(CFG, u + 2);
    if (route_mask(u, u + 2) != 1 << PortEast || route_mask(u + 1, u + 2) != 1 << PortEast) begin
      fail("the line is not routed east on its adaptive masks");
      return;
    end
    $display("%s: %0d-flit requests from (%0d,%0d) through (%0d,%0d) to (%0d,%0d)", test_name,
             max_length, node_x(CFG, u), node_y(CFG, u), node_x(CFG, u + 1), node_y(CFG, u + 1),
             node_x(CFG, u + 2), node_y(CFG, u + 2));

    // Keep the source backlogged and watch the east output of U
    window_open  = cycle + warmup_cycles;
    window_close = window_open + run_cycles;
    while (cycle < window_close && errors < 20) begin
      cld_flit_t flit;
      while (pending(source, VcReqAdaptive) < 3) begin
        void'(new_packet(source, target, 0, KindAdaptive, max_length));
      end
      @(posedge clk);
      flit = u_mesh.router_out_flit[u][PortEast];
      if (cycle < window_open || !flit.valid) continue;
      flits++;
      if (!flit.head) continue;
      if (flit.vc == VcReqEscape) escape_heads++;
      if (flit.vc != VcReqAdaptive) continue;
      if (last_head >= 0 && int'(cycle - last_head) > widest) widest = int'(cycle - last_head);
      if (first_head < 0) first_head = cycle;
      last_head = cycle;
      adaptive_heads++;
    end

    // Report the mean spacing of adaptive grants
    if (adaptive_heads < 2) begin
      fail("fewer than two adaptive heads in the window");
      return;
    end
    spacing = real'(last_head - first_head) / real'(adaptive_heads - 1);
    $display(
        "%s: %0d adaptive heads every %.2f cycles (widest gap %0d), %0d escape heads, %.3f flit per cycle on the link",
        test_name, adaptive_heads, spacing, widest, escape_heads, real'(flits) / real'(run_cycles));
    $display("%s: link monitor checked %0d allocation reports and %0d adaptive grants before all credits were back",
             test_name, u_monitor.reports_seen, u_monitor.reuse_grants);
    if (spacing > spacing_limit) begin
      fail($sformatf("adaptive grants every %.2f cycles, more than %.1f", spacing, spacing_limit));
    end
    wait_delivered(2000);
  endtask

  // Keep every endpoint offering packets of 1 to 5 flits in both classes at a
  // rate that reaches or passes saturation, with the deadlock watchdog armed
  task automatic run_overload();
    longint start = cycle;
    longint flits_start;
    int fell = 0;
    int adaptive = 0;
    int worst = 0;
    int worst_id = 0;
    real accepted;
    traffic_mode = ModeOverload;
    window_start = cycle;
    window_end = cycle + run_cycles;
    $display("%s: %0d packets per 1000 cycles per endpoint for %0d cycles, patience %0d", test_name,
             rate, run_cycles, patience);
    while (cycle < window_end && errors < 20) begin
      @(posedge clk);
      if ((cycle - start) % 5000 == 0) begin
        $display("%s: cycle %0d, %0d packets delivered, %0d in flight or queued", test_name,
                 cycle - start, delivered_count, packets.size() - delivered_count);
        $fflush();
      end
    end
    traffic_mode = ModeIdle;
    accepted = real'(window_flits) / real'(Tiles) / real'(run_cycles);
    wait_delivered(20000);
    foreach (packets[i]) begin
      int latency = int'(packets[i].eject_cycle - packets[i].inject_cycle);
      if (latency > worst) begin
        worst = latency;
        worst_id = i;
      end
      if (packets[i].kind != KindAdaptive) continue;
      adaptive++;
      if (packets[i].eject_vc % 3 == KindEscape) fell++;
    end
    $display(
        "%s: worst latency %0d cycles, packet %0d from endpoint %0d to %0d on VC %0d, %0d flits, arrived on VC %0d",
        test_name, worst, worst_id, packets[worst_id].src, packets[worst_id].dst,
        packets[worst_id].vc(), packets[worst_id].length, packets[worst_id].eject_vc);
    $display(
        "%s: %0d packets, %.3f flit/node/cycle accepted at the tiles, %0d of %0d adaptive packets fell back to escape",
        test_name, packets.size(), accepted, fell, adaptive);
    $display("%s: %.1f%% of the offered packets found their source queue full", test_name,
             100.0 * overload_refused / (overload_refused + packets.size()));
    if (monitor_on) begin
      $display(
          "%s: link monitor counts %0d fall-backs at the source router and %0d mid-route, and at most %0d grants of an escape VC past a waiting escape head",
          test_name, u_monitor.fallback_source, u_monitor.fallback_midroute,
          u_monitor.escape_passed_worst);
      $display("%s: link monitor checked %0d allocation reports and %0d adaptive grants before all credits were back",
               test_name, u_monitor.reports_seen, u_monitor.reuse_grants);
      if (u_monitor.fallback_midroute == 0) fail("no adaptive packet fell back mid-route");
    end
  endtask

  task automatic run_random();
    int reported = 0;
    traffic_mode = ModeRandom;
    while (packets.size() < packet_limit && errors < 20) begin
      @(posedge clk);
      if (delivered_count >= reported + packet_limit / 4) begin
        reported = delivered_count;
        $display("%s: %0d of %0d packets delivered", test_name, delivered_count, packet_limit);
      end
    end
    traffic_mode = ModeIdle;
    wait_delivered(20000);
    $display("%s: %0d packets delivered", test_name, delivered_count);
  endtask

  task automatic run_saturation();
    real accepted;
    traffic_mode = ModeSaturation;
    window_start = cycle + warmup_cycles;
    window_end   = window_start + run_cycles;
    $display("%s: warming up for %0d cycles, measuring for %0d", test_name, warmup_cycles,
             run_cycles);
    while (cycle < window_end && errors < 20) @(posedge clk);
    traffic_mode = ModeIdle;
    accepted = real'(window_flits) / real'(Tiles) / real'(run_cycles);
    $display("%s: accepted %.3f flit/node/cycle with %s tables (target %.3f)", test_name, accepted,
             tables, target);
    if (accepted < target) fail($sformatf("throughput %.3f below %.3f", accepted, target));
    wait_delivered(50000);
  endtask

  // Parse a comma-separated list of offered loads
  function automatic void parse_loads(string text, ref real loads[$]);
    int start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) loads.push_back(text.substr(start, i - 1).atoreal());
        start = i + 1;
      end
    end
  endfunction

  // Drop packets that have not left their source, deliver the rest and
  // expect an idle network, so the next load starts from an empty mesh
  task automatic drain_openloop();
    int waited = 0;
    int in_flight;
    traffic_mode = ModeIdle;
    for (int e = 0; e < Endpoints; e++) begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        while (send_queue[e][vc].size() > (send_index[e][vc] > 0 ? 1 : 0)) begin
          void'(send_queue[e][vc].pop_back());
        end
      end
    end
    do begin
      in_flight = 0;
      foreach (packets[i]) begin
        if (packets[i].inject_cycle >= 0 && !packets[i].delivered) in_flight++;
      end
      if (in_flight > 0) repeat (50) @(posedge clk);
      waited += 50;
    end while (in_flight > 0 && waited < 20000);
    if (in_flight > 0) fail($sformatf("%0d packets still in the mesh after the load", in_flight));

    // Wait for the last credits
    waited = 0;
    while (waited < 500) begin
      bit all_idle = 1'b1;
      for (int n = 0; n < Nodes; n++) if (node_live(CFG, n) && !idle[n]) all_idle = 1'b0;
      if (all_idle) break;
      @(posedge clk);
      waited++;
    end
    if (waited >= 500) fail("mesh did not report idle between loads");

    // Forget the delivered and dropped packets
    packets.delete();
    first_open = 0;
    delivered_count = 0;
    last_progress   = cycle;
  endtask

  // Offer one load with Bernoulli creation and measure the window
  task automatic measure_load(input real load, output bit stable, output real accepted);
    real offered;
    real mean_backlog[2];
    real latency_mean;
    int half_end;
    int half;
    bit keeps_up;
    bit grows;
    string verdict;

    // Start the point
    create_chance = int'(load / real'(max_length) * real'(ChanceScale));
    source_backlog = 0;
    window_created = 0;
    window_flits = 0;
    backlog_sum = '{0.0, 0.0};
    latency_count = 0;
    latency_sum = 0.0;
    foreach (latency_bins[bin]) latency_bins[bin] = 0;
    window_start = cycle + warmup_cycles;
    window_end = window_start + run_cycles;
    half_end = run_cycles / 2;
    if (instrument) u_monitor.start_window(window_start, window_end);
    traffic_mode = ModeOpenLoop;

    // Sample the backlog every cycle of the window
    while (cycle < window_end && errors < 20) begin
      @(posedge clk);
      if (cycle >= window_start && cycle < window_end) begin
        half = cycle - window_start < half_end ? 0 : 1;
        backlog_sum[half] += real'(source_backlog);
      end
    end

    // Judge the point
    offered = real'(window_created) / real'(Tiles) / real'(run_cycles);
    accepted = real'(window_flits) / real'(Tiles) / real'(run_cycles);
    mean_backlog[0] = backlog_sum[0] / real'(half_end);
    mean_backlog[1] = backlog_sum[1] / real'(run_cycles - half_end);
    latency_mean = latency_count > 0 ? latency_sum / real'(latency_count) : 0.0;
    keeps_up = accepted >= 0.98 * offered;
    grows = mean_backlog[1] > mean_backlog[0] + real'(Tiles * max_length);
    stable = keeps_up && !grows;
    verdict = "stable";
    if (!keeps_up) verdict = "saturated";
    else if (grows) verdict = "backlog grows";
    $display(
        "%s: load %.3f created %.4f accepted %.4f (%.1f%%) latency mean %.1f p99 %0d backlog %.0f to %.0f flits %s",
        test_name, load, offered, accepted, offered > 0.0 ? 100.0 * accepted / offered : 0.0,
        latency_mean, latency_percentile(0.99), mean_backlog[0], mean_backlog[1], verdict);

    // Expect the generator to offer what was asked
    if (offered < 0.9 * load || offered > 1.1 * load) begin
      fail($sformatf("created %.4f flit/node/cycle at an offered load of %.3f", offered, load));
    end
    if (instrument) u_monitor.report(load);
    $fflush();
    drain_openloop();
  endtask

  // Sweep offered loads and report the highest stable one
  task automatic run_openloop();
    real loads[$];
    real saturation = 0.0;
    real lowest_unstable = 1.0;
    real accepted;
    bit stable;
    bit custom = load_list != "";
    string goal = "reported only";
    $display("%s: %s tables, %0d-flit packets, warm-up %0d cycles, window %0d cycles", test_name,
             tables, max_length, warmup_cycles, run_cycles);

    // Take the given loads, or 0.05 to 0.40 in steps of 0.05 and then every
    // 0.01 between the highest stable step and the next
    if (custom) parse_loads(load_list, loads);
    else for (int step = 1; step <= 8; step++) loads.push_back(0.05 * step);
    for (int point = 0; point < loads.size() && errors < 20; point++) begin
      measure_load(loads[point], stable, accepted);
      if (stable && loads[point] > saturation) saturation = loads[point];
      if (!stable && loads[point] < lowest_unstable) lowest_unstable = loads[point];
      if (!custom && !stable && point < 8 && point > 0 && loads.size() == 8) begin
        for (int fine = 1; fine <= 4; fine++) loads.push_back(loads[point-1] + 0.01 * fine);
      end
    end

    // Report the figure
    if (lowest_unstable < saturation) begin
      $display("%s: note that the load %.3f was unstable below the highest stable load", test_name,
               lowest_unstable);
    end
    if (target > 0.0) goal = $sformatf("target %.3f", target);
    $display("%s: saturation %.3f flit/node/cycle with %s tables by the open-loop method, %s",
             test_name, saturation, tables, goal);
    if (saturation < target) begin
      fail($sformatf("saturation %.3f below %.3f", saturation, target));
    end
  endtask

  task automatic run_express();
    traffic_mode = ModeExpress;
    repeat (run_cycles) begin
      @(posedge clk);
      if (cycle % 20000 == 0) begin
        $display("%s: cycle %0d, %0d express packets, worst margin %0d", test_name, cycle,
                 express_delivered, express_worst_margin);
        $fflush();
      end
      if (errors >= 20) break;
    end
    traffic_mode = ModeIdle;
    $display("%s: %0d express packets, worst margin to 3h+16 is %0d cycles", test_name,
             express_delivered, express_worst_margin);

    // Trace the worst packet and expect the monitor to agree on its margin
    u_monitor.print_worst();
    if (u_monitor.express_worst_margin != express_worst_margin) begin
      fail($sformatf(
           "link monitor finds a worst margin of %0d cycles", u_monitor.express_worst_margin));
    end
    if (express_priority && u_monitor.express_passed > 0) begin
      fail($sformatf(
           "best-effort flits took an output from a waiting express flit in %0d cycles",
           u_monitor.express_passed
           ));
    end
    if (express_delivered == 0) fail("no express packet was delivered");
    wait_delivered(100000);
  endtask

  // Drain, then report
  task automatic finish_test();
    int waited = 0;

    // Keep freeing sink buffers so every credit can return
    traffic_mode = ModeIdle;
    ready = 100;
    foreach (sink_hold[e]) sink_hold[e] = 1'b0;
    cfg_req.drain <= 1'b1;
    repeat (4) @(posedge clk);
    while (waited < 500) begin
      bit all_idle = 1'b1;
      for (int n = 0; n < Nodes; n++) if (node_live(CFG, n) && !idle[n]) all_idle = 1'b0;
      if (all_idle) break;
      @(posedge clk);
      waited++;
    end
    engine_on = 1'b0;
    if (u_monitor.mismatches > 0)
      fail($sformatf("link monitor found %0d faults", u_monitor.mismatches));
    if (waited >= 500) begin
      fail("mesh did not report idle after traffic");
      for (int n = 0; n < Nodes; n++) begin
        if (node_live(CFG, n) && !idle[n]) $display("  router %0d is not idle", n);
      end
    end
    foreach (packets[i]) begin
      if (!packets[i].delivered) begin
        fail($sformatf(
             "packet %0d from endpoint %0d to %0d never arrived", i, packets[i].src, packets[i].dst
             ));
      end
    end
    if (errors == 0) begin
      $display("PASS %s (%s configuration, %0d packets, %0d cycles)", test_name, NAME,
               packets.size(), cycle);
`ifdef CLD_COVERAGE_SAVE
      cld_mesh_tb_pkg::cld_coverage_save();
`endif
      $finish;
    end else begin
      $display("FAIL %s (%s configuration, %0d errors)", test_name, NAME, errors);
      $fatal(1, "test failed");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence

  initial begin
    int status;
    rst_n = 1'b1;
    #2;
    wait (enabled);
    worst_margin = 1000;
    express_worst_margin = 1000;
    window_start = -1;
    window_end = -1;

    // Build the tables
    if (cld_model_from_cfg(CFG) != 0) fail("model rejected the configuration");
    if (graph == "") status = cld_model_graph_all_to_all();
    else status = cld_model_graph_load(graph);
    if (status <= 0) fail($sformatf("communication graph %s gave no flows", graph));
    if (escape_routes != "split" && escape_routes != "shared") begin
      fail($sformatf("unknown escape routes %s", escape_routes));
    end
    cld_model_split_classes(escape_routes == "split" ? 1 : 0);
    status = cld_model_build(tables == "escape" ? 0 : 1);
    if (status != 0) fail($sformatf("model found %0d faults in its tables", status));
    cld_model_report();

    // Cross-check endpoint numbering against the package
    if (cld_model_num_endpoints() != Endpoints) fail("model and package count endpoints apart");
    for (int e = 0; e < Endpoints; e++) begin
      endpoint_node[e] = cld_model_endpoint_node(e);
      endpoint_port[e] = cld_model_endpoint_port(e);
      if (e < Tiles && endpoint_node[e] != tile_node(CFG, e)) fail("tile numbering differs");
      if (e >= Tiles && ap_index(CFG, endpoint_node[e], endpoint_port[e]) != e - Tiles) begin
        fail($sformatf("access point %0d numbering differs", e - Tiles));
      end
    end
    for (int f = 0; f < cld_model_graph_size(); f++) begin
      flows_from[cld_model_flow_source(f)].push_back(f);
    end

    // Narrow the masks of the ring test before the tables are written
    if (test_name == "ring") prepare_ring();

    // Give the monitor the routes
    for (int n = 0; n < Nodes; n++) begin
      if (!node_live(CFG, n)) continue;
      for (int d = 0; d < Nodes; d++) begin
        u_monitor.set_route(n, d, route_mask(n, d), cld_model_escape_port(n, d, 0),
                            cld_model_escape_port(n, d, 1));
      end
    end

    // Reset with idle inputs
    for (int e = 0; e < Endpoints; e++) begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        credits[e][vc]   = VcDepth;
        receiving[e][vc] = -1;
      end
    end
    cfg_req = '0;
    cfg_req.drain = 1'b1;
    cfg_req.patience = PatienceWidth'(patience);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Load tables while drained, then open the network
    load_tables();
    if (errors > 0) finish_test();
    cfg_req.drain <= 1'b0;
    last_progress = cycle;
    engine_on = 1'b1;
    monitor_on = instrument || test_name inside {"express", "ring", "stalled", "spacing", "overload"};
    $display("%s: tables loaded, starting traffic at cycle %0d", test_name, cycle);

    case (test_name)
      "zero_load", "zero_load_express": run_zero_load();
      "around_region": run_around_region();
      "corner_fallback": run_corner_fallback();
      "ring": run_ring();
      "stalled": run_stalled();
      "spacing": run_spacing();
      "overload": run_overload();
      "random": run_random();
      "saturation": run_saturation();
      "openloop": run_openloop();
      "express": run_express();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

`ifdef CLD_MESH_SMALL
  // Every router enters and leaves reset in the same cycle
  logic [MaxNodes-1:0] live_nodes;
  always_comb begin
    live_nodes = '0;
    for (int n = 0; n < Nodes; n++) live_nodes[n] = node_live(CFG, n);
  end

  assert property (@(posedge clk) (router_in_reset & live_nodes) == '0 ||
                                   (router_in_reset & live_nodes) == live_nodes)
  else fail($sformatf("routers %b in reset, others out", router_in_reset & live_nodes));
`endif

  // Stop a run that never ends
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 3_000_000;
    #3;
    if (enabled) begin
      wait (cycle >= limit);
      fail($sformatf("watchdog expired after %0d cycles", limit));
      $display("FAIL %s (%s configuration, watchdog)", test_name, NAME);
      $fatal(1, "watchdog");
    end
  end

endmodule
