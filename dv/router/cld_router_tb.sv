// Router unit testbench

module cld_router_tb;
  import cld_pkg::*;

  localparam cld_cfg_t CFG = CldDefaultCfg;
  localparam int MaxPackets = 1 << 16;
  localparam int StallLimit = 3000;
  localparam longint CycleLimit = 400000;
  localparam int HopLatency = 3;
  localparam int CreditDelay = 2;
  localparam int CreditLoop = 5;
  localparam int CreditTurn = CreditLoop - CreditDelay;
  localparam int ErrorLimit = 20;
  localparam int HistoryDepth = 8;
  localparam int ReportDelay = 2;
  localparam int RuleTurn = CreditTurn;
  localparam int PatienceReset = int'(CfgPatienceReset);

  typedef struct {
    int in_port;
    cld_vc_t vc;
    cld_endpoint_t dst;
    int length;
    longint ready_at;
    int gap;
    longint body_at;
    longint head_in;
    longint head_out;
    cld_due_t due_in;
    longint tail_in;
    longint tail_out;
    bit sink;
    bit reported;
    bit done;
    int out_port;
    cld_vc_t out_vc;
    int flits_out;
    bit report_owed;
    bit ap_eject;
    longint report_earliest;
    longint report_at;
    longint head_credit_at;
    longint tail_credit_at;
    longint report_in_at;
  } packet_t;

  typedef struct {
    bit write;
    int node;
    int offset;
    logic [RegWidth-1:0] wdata;
  } cfg_access_t;

  typedef struct {
    longint  due;
    cld_vc_t vc;
  } credit_return_t;

  typedef struct {
    int id;
    int index;
    longint sent;
  } flit_record_t;

  typedef struct {
    int port;
    cld_endpoint_t dst;
    longint sent;
  } bad_flit_t;

  typedef struct {
    int id;
    longint due;
    longint ordinal;
  } report_due_t;

  typedef struct {
    longint in_sent;
    longint in_credit;
    longint out_flits;
    longint out_credit;
  } history_t;

  // Clock, reset and straps

  logic clk;
  logic rst_n;
  cld_node_t node_id;
  logic [NumPorts-1:0] present;
  logic [NumPorts-1:0] region;

  initial begin
    clk = 1'b0;
    forever #1040 clk = ~clk;
  end

  // Device under test

  cld_flit_t [NumPorts-1:0] in_flit;
  cld_credit_t [NumPorts-1:0] in_credit;
  cld_flit_t [NumPorts-1:0] out_flit;
  cld_credit_t [NumPorts-1:0] out_credit;
  cld_cfgbus_req_t cfg_req;
  cld_cfgbus_rsp_t cfg_rsp;
  logic [MaxNodes-1:0] dest_valid;
  logic idle;
  cld_route_err_t route_err;

  cld_router #(
      .CFG(CFG),
      .flit_t(cld_flit_t),
      .credit_t(cld_credit_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .node_id_i(node_id),
      .port_present_i(present),
      .port_region_i(region),
      .in_flit_i(in_flit),
      .in_credit_o(in_credit),
      .out_flit_o(out_flit),
      .out_credit_i(out_credit),
      .cfg_req_i(cfg_req),
      .cfg_rsp_o(cfg_rsp),
      .dest_valid_o(dest_valid),
      .idle_o(idle),
      .route_err_o(route_err)
  );

  // Route unit of the reduced layout build
  // It sits beside the router with its own table bus and flit inputs, which only the
  // reduced_table test drives, because the table size is fixed at build time.
  localparam int unsigned ReducedNodes = 4;

  cld_cfgbus_req_t reduced_cfg_req;
  cld_cfgbus_rsp_t reduced_cfg_rsp;
  logic [MaxNodes-1:0] reduced_dest_valid;
  cld_flit_t [NumPorts-1:0] reduced_flit;
  cld_route_t [NumPorts-1:0] reduced_route;
  cld_endpoint_t [NumPorts-1:0] reduced_next_dst;
  cld_port_t [NumPorts-1:0] reduced_next_port;
  logic [NumPorts-1:0] reduced_next_rsp;
  cld_route_t [NumPorts-1:0] reduced_next_route;

  cld_route #(
      .CFG(CFG),
      .flit_t(cld_flit_t),
      .TABLE_NODES(ReducedNodes)
  ) reduced_route_unit (
      .clk_i(clk),
      .rst_ni(rst_n),
      .node_id_i(node_id),
      .port_present_i(present),
      .port_region_i(region),
      .cfg_req_i(reduced_cfg_req),
      .cfg_rsp_o(reduced_cfg_rsp),
      .dest_valid_o(reduced_dest_valid),
      .in_flit_i(reduced_flit),
      .in_route_o(reduced_route),
      .next_dst_i(reduced_next_dst),
      .next_port_i(reduced_next_port),
      .next_rsp_i(reduced_next_rsp),
      .next_due_i('0),
      .next_route_o(reduced_next_route),
      .head_i('0),
      .head_route_i('0),
      .wait_count_i('0),
      .out_ready_i('0),
      .out_credit_i('0),
      .req_valid_o(),
      .req_port_o(),
      .req_vc_o(),
      .urgency_o()
  );

  // Testbench state

  string test_name;
  int errors;
  longint cycle;
  longint last_progress;
  logic [31:0] rng;

  packet_t packets[MaxPackets];
  int packet_count;
  int first_live_id;
  int done_count;
  int sunk_count;

  int pending[NumPorts][$];
  int current[NumPorts][NumVcs];
  int next_flit[NumPorts][NumVcs];
  int send_credit[NumPorts][NumVcs];
  int last_vc[NumPorts];
  int send_rate;
  longint next_send[NumPorts][NumVcs];
  flit_record_t in_fifo[NumPorts][NumVcs][$];
  flit_record_t leaving[NumPorts];
  longint leaving_at[NumPorts];
  bit exact_flit_latency;
  int allowance[NumPorts][NumVcs];
  longint released_at[NumPorts][NumVcs];
  int throttle;
  bit turn_check[NumPorts][NumVcs];
  longint freed[NumPorts][NumVcs][$];
  longint last_out[NumPorts][NumVcs];
  int turn_checked;
  int timed_heads;
  logic idle_before;

  int outstanding[NumPorts][NumVcs];
  longint empty_since[NumPorts][NumVcs];
  bit hold[NumPorts][NumVcs];
  credit_return_t credit_queue[NumPorts][$];
  int open_packet[NumPorts][NumVcs];
  int extra_delay_max;
  int extra_delay_percent;
  longint port_flits[NumPorts];
  longint vc_flits[NumPorts][NumVcs];

  cld_table_entry_t tables[MaxNodes][MaxNodes];
  cfg_access_t cfg_queue[$];
  cld_cfgbus_rsp_t cfg_expect[4];
  bit cfg_expect_valid[4];
  longint last_own_write;
  logic drain;
  logic [PatienceWidth-1:0] patience;

  int sink_queue[$];
  longint cum_in_sent;
  longint cum_in_credit;
  longint cum_out_flits;
  longint cum_out_credit;
  history_t history[HistoryDepth];
  bit exact_latency[NumVcs];
  bit check_zero_load_port;
  bit exact_report;
  bit trace;
  bit noise;
  int repeats[string];
  logic [NumVcs-1:0] vc_mask;
  logic [NumPorts-1:0] port_mask;
  longint reset_released_at;
  longint reset_started_at;
  bad_flit_t bad_queue[$];
  int bad_rate;
  longint bad_all_at;
  int bad_sent;
  int bad_reported;
  int bad_hidden;
  int credit_delay;
  int due_lateness;

  // Allocation reports owed to the router, per output port and class
  report_due_t report_queue[NumPorts][NumClasses][$];
  longint flits_sent_out[NumPorts][NumVcs];
  longint credits_back[NumPorts][NumVcs];
  int heads_out[NumPorts][NumClasses];
  int reports_back[NumPorts][NumClasses];
  longint reports_caught_at[NumPorts][NumClasses];
  bit hold_report[NumPorts][NumClasses];
  int report_delay_max;
  int report_late_percent;
  int report_tail_percent;
  int report_throttle;
  int next_report_late;
  bit report_noise;
  int reuse_grants;
  int late_reports;

  // Heads the router owes a report for, per input port and class
  int report_expect[NumPorts][NumClasses][$];
  bit free_upstream;
  int reuse_sends;
  int reports_checked;

  // Report and stop

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors >= ErrorLimit) begin
      $display("FAIL %s: %0d errors, stopped early", test_name, errors);
      $fatal(1);
    end
  endfunction

  // Count repeats of one kind of failure after reporting the first
  function automatic void fail_once(string kind, string message);
    if (!repeats.exists(kind)) begin
      repeats[kind] = 0;
      fail(message);
    end else begin
      repeats[kind]++;
    end
  endfunction

  // Seeded generator

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int pick(int count);
    return (count <= 1) ? 0 : int'(next_random() % count);
  endfunction

  function automatic bit chance(int percent);
    return pick(100) < percent;
  endfunction

  // Port and class functions

  function automatic bit is_link_port(int port);
    return port < NumDirs && present[port] && !region[port];
  endfunction

  function automatic bit reads_own_table(int port);
    return port == PortLocal || (port < NumDirs && region[port]);
  endfunction

  function automatic bit rsp_class(cld_vc_t vc);
    return vc >= VcRspEscape;
  endfunction

  function automatic int vc_kind(cld_vc_t vc);
    return vc % 3;
  endfunction

  function automatic cld_vc_t class_vc(bit response, int kind);
    return cld_vc_t'((response ? 3 : 0) + kind);
  endfunction

  function automatic bit entry_valid(cld_table_entry_t entry, bit response);
    return response ? entry.rsp_valid : entry.req_valid;
  endfunction

  function automatic int entry_escape(cld_table_entry_t entry, bit response);
    return response ? int'(entry.rsp_escape) : int'(entry.req_escape);
  endfunction

  function automatic bit is_ejection(int port);
    return port == PortLocal || (port < NumDirs && present[port] && region[port]);
  endfunction

  function automatic bit access_point_here(cld_endpoint_t dst);
    return dst.node == node_id && dst.port < NumDirs && region[dst.port];
  endfunction

  // Only ports that face a router carry allocation reports
  function automatic bit reports_from(int port);
    return is_link_port(port);
  endfunction

  // Return 1 when the packet must be sunk at this router
  function automatic bit unroutable_here(cld_endpoint_t dst, cld_vc_t vc);
    cld_table_entry_t entry;
    bit response;
    int escape;
    response = rsp_class(vc);
    if (dst.node == node_id) return !is_ejection(int'(dst.port));
    entry = tables[node_id][dst.node];
    if (!entry_valid(entry, response)) return 1'b1;
    escape = entry_escape(entry, response);
    if (!is_link_port(escape)) return 1'b1;
    for (int d = 0; d < NumDirs; d++) begin
      if (entry.adaptive[d] && !is_link_port(d)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Ports a packet may leave through at this router
  function automatic logic [NumPorts-1:0] exits_here(cld_endpoint_t dst, cld_vc_t vc);
    cld_table_entry_t entry;
    logic [NumPorts-1:0] exits;
    if (dst.node == node_id) return NumPorts'(1) << dst.port;
    entry = tables[node_id][dst.node];
    exits = NumPorts'(1) << entry_escape(entry, rsp_class(vc));
    if (vc_kind(vc) == 1) exits |= {1'b0, entry.adaptive};
    return exits;
  endfunction

  // Route that the upstream router computes for this router
  function automatic cld_route_t upstream_route(cld_endpoint_t dst, cld_vc_t vc);
    cld_route_t route;
    cld_table_entry_t entry;
    bit response;
    route = '0;
    response = rsp_class(vc);
    if (dst.node == node_id) begin
      route.unroutable = 1'b0;
      route.adaptive = '0;
      route.escape = dst.port;
      return route;
    end
    entry = tables[node_id][dst.node];
    route.unroutable = !entry_valid(entry, response);
    route.adaptive = entry.adaptive;
    route.escape = cld_port_t'(entry_escape(entry, response));
    return route;
  endfunction

  function automatic longint max_cycle(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Flit payloads

  function automatic logic [31:0] mix(int id, int index, int word);
    logic [31:0] value;
    value = 32'h9e37_79b9 * (id * 16 + index + 1) + 32'h7f4a_7c15 * (word + 1);
    value ^= value >> 15;
    value *= 32'h2c1b_3c6d;
    value ^= value >> 12;
    return value;
  endfunction

  function automatic logic [FlitWidth-1:0] make_payload(int id, int index, cld_endpoint_t dst);
    logic [FlitWidth-1:0] payload;
    for (int word = 0; word < FlitWidth / 32; word++) payload[word*32+:32] = mix(id, index, word);
    payload[63:32] = id;
    payload[71:64] = index;
    if (index == 0) payload[EndpointWidth-1:0] = dst;
    return payload;
  endfunction

  // Clear the testbench side of every link

  task automatic clear_links();
    for (int p = 0; p < NumPorts; p++) begin
      pending[p].delete();
      credit_queue[p].delete();
      last_vc[p] = 0;
      leaving_at[p] = -1;
      for (int v = 0; v < NumVcs; v++) begin
        in_fifo[p][v].delete();
        next_send[p][v]   = 0;
        allowance[p][v]   = 0;
        released_at[p][v] = -1;
        freed[p][v].delete();
        last_out[p][v] = -1;
        current[p][v] = -1;
        next_flit[p][v] = 0;
        send_credit[p][v] = VcDepth;
        outstanding[p][v] = 0;
        empty_since[p][v] = 0;
        open_packet[p][v] = -1;
        flits_sent_out[p][v] = 0;
        credits_back[p][v] = 0;
      end
      for (int c = 0; c < NumClasses; c++) begin
        report_queue[p][c].delete();
        report_expect[p][c].delete();
        heads_out[p][c] = 0;
        reports_back[p][c] = 0;
        reports_caught_at[p][c] = -100;
      end
    end
    cfg_queue.delete();
    sink_queue.delete();
    bad_queue.delete();
    for (int i = 0; i < 4; i++) cfg_expect_valid[i] = 1'b0;
    first_live_id = packet_count;
    done_count = 0;
    sunk_count = 0;
    cum_in_sent = 0;
    cum_in_credit = 0;
    cum_out_flits = 0;
    cum_out_credit = 0;
    for (int i = 0; i < HistoryDepth; i++) history[i] = '{0, 0, 0, 0};
    for (int n = 0; n < MaxNodes; n++) begin
      for (int d = 0; d < MaxNodes; d++) tables[n][d] = '0;
    end
  endtask

  // Check the outputs stay quiet in reset

  task automatic check_reset_outputs();
    for (int p = 0; p < NumPorts; p++) begin
      if (out_flit[p].valid === 1'b1) fail($sformatf("output %0d sends a flit in reset", p));
      if (in_credit[p].valid === 1'b1) fail($sformatf("input %0d returns a credit in reset", p));
      if (in_credit[p].report !== '0) fail($sformatf("input %0d sends a report in reset", p));
    end
    if (route_err.valid === 1'b1) fail("route error reported in reset");
    if (cfg_rsp.ack === 1'b1) fail("configuration response in reset");
  endtask

  // Check one flit on an output link

  task automatic check_head(int port, cld_flit_t flit, int id, longint now);
    packet_t packet;
    cld_table_entry_t entry;
    cld_route_t expected;
    logic [NumPorts-1:0] exits;
    int kind;
    int escape;
    int next_node;
    bit response;
    bit out_class;
    bit by_empty;
    bit by_report;
    int late;
    packet = packets[id];
    kind = vc_kind(packet.vc);
    response = rsp_class(packet.vc);
    exits = exits_here(packet.dst, packet.vc);

    // Check the class and the output VC kind
    if (rsp_class(flit.vc) != response)
      fail($sformatf("packet %0d changed class from VC %0d to VC %0d", id, packet.vc, flit.vc));
    if (packet.dst.node == node_id) escape = packet.dst.port;
    else escape = entry_escape(tables[node_id][packet.dst.node], response);
    case (kind)
      0, 2: begin
        if (flit.vc != packet.vc || port != escape)
          fail($sformatf(
               "packet %0d on VC %0d left on port %0d VC %0d, expected port %0d VC %0d",
               id,
               packet.vc,
               port,
               flit.vc,
               escape,
               packet.vc
               ));
      end
      default: begin
        if (!((flit.vc == packet.vc && exits[port]) || (flit.vc == class_vc(
                response, 0
            ) && port == escape)))
          fail($sformatf(
               "adaptive packet %0d left on port %0d VC %0d, allowed ports %b or escape port %0d",
               id,
               port,
               flit.vc,
               exits,
               escape
               ));
      end
    endcase

    // Check an adaptive head at zero load takes a port of its mask
    if (check_zero_load_port && kind == 1) begin
      if (packet.dst.node != node_id) begin
        entry = tables[node_id][packet.dst.node];
        if (entry.adaptive == '0) begin
          if (port != escape || flit.vc != class_vc(response, 0))
            fail($sformatf("packet %0d with empty mask did not take escape at once", id));
        end else if (port >= NumDirs || !entry.adaptive[port] || flit.vc != packet.vc) begin
          fail($sformatf(
               "packet %0d at zero load left on port %0d VC %0d, outside mask %b",
               id,
               port,
               flit.vc,
               entry.adaptive
               ));
        end
      end else if (flit.vc != packet.vc) begin
        fail($sformatf("packet %0d at zero load did not eject on its adaptive VC", id));
      end
    end

    // Check an adaptive VC on a router link is granted empty or with every head reported
    if (vc_kind(flit.vc) == 1 && is_link_port(port)) begin
      out_class = rsp_class(flit.vc);
      by_empty = outstanding[port][flit.vc] == 1 && empty_since[port][flit.vc] <= now - RuleTurn;
      by_report = reports_back[port][out_class] == heads_out[port][out_class] &&
          reports_caught_at[port][out_class] <= now - RuleTurn;
      if (!by_empty && !by_report)
        fail($sformatf(
             "packet %0d granted adaptive VC %0d of port %0d with %0d flits downstream and %0d heads unreported",
             id,
             flit.vc,
             port,
             outstanding[port][flit.vc] - 1,
             heads_out[port][out_class] - reports_back[port][out_class]
             ));
      if (!by_empty) reuse_grants++;

      // Owe a report at a random lateness, never after the head's own credit, or with the
      // tail's credit as a downstream access point reports
      late = chance(report_late_percent) ? pick(report_delay_max + 1) : 0;
      if (next_report_late >= 0) late = next_report_late;
      next_report_late = -1;
      if (late > 0) late_reports++;
      if (chance(report_tail_percent))
        report_queue[port][out_class].push_back(
            '{id: id, due: CycleLimit * 2,
            ordinal: flits_sent_out[port][flit.vc] - 2 + packet.length});
      else
        report_queue[port][out_class].push_back('{id: id, due: now + ReportDelay + late,
                                                ordinal: flits_sent_out[port][flit.vc] - 1});
      heads_out[port][out_class]++;
    end

    // Check the next-hop route
    expected = '0;
    if (is_link_port(port)) begin
      next_node = neighbour(CFG, int'(node_id), port);
      if (next_node == int'(packet.dst.node)) begin
        expected.escape = packet.dst.port;
      end else begin
        entry = tables[next_node][packet.dst.node];
        expected.unroutable = !entry_valid(entry, response);
        expected.adaptive = entry.adaptive;
        expected.escape = cld_port_t'(entry_escape(entry, response));
      end

      // Expect the stamp of a router link advanced by one hop; one from the router's own
      // counter is not known here
      if (reads_own_table(packet.in_port)) expected.due = flit.route.due;
      else expected.due = packet.due_in + cld_due_t'(3);
      if (expected.unroutable ? !flit.route.unroutable : flit.route != expected)
        fail($sformatf(
             "packet %0d to node %0d on port %0d carries route %h, expected %h",
             id,
             packet.dst.node,
             port,
             flit.route,
             expected
             ));
    end else if (flit.route != '0) begin
      fail_once("ejection route", $sformatf(
                "packet %0d (input %0d VC %0d, destination %0d.%0d) ejected on port %0d with route %h",
                id,
                packet.in_port,
                packet.vc,
                packet.dst.node,
                packet.dst.port,
                port,
                flit.route
                ));
    end

    // Check the latency where it is exact
    if (exact_latency[packet.vc]) timed_heads++;
    if (exact_latency[packet.vc] && now - packet.head_in != HopLatency)
      fail($sformatf(
           "packet %0d VC %0d took %0d cycles from input %0d to output %0d",
           id,
           packet.vc,
           now - packet.head_in,
           packet.in_port,
           port
           ));
    // Check a head that passed at zero load was reported with its credit
    if (packet.report_owed && !packet.ap_eject && now - packet.head_in == HopLatency &&
        packet.report_at >= 0 && packet.report_at != packet.head_in + 2)
      fail_once("zero-load report", $sformatf(
                "packet %0d passed in %0d cycles but was reported at %0d, expected %0d",
                id,
                HopLatency,
                packet.report_at,
                packet.head_in + 2
                ));
    packets[id].head_out = now;
    packets[id].out_port = port;
    packets[id].out_vc   = flit.vc;
  endtask

  task automatic check_flit(int port, cld_flit_t flit, longint now);
    int id;
    int index;
    int extra;
    int source;
    longint expected;
    if (!present[port]) fail($sformatf("flit on absent output %0d", port));
    if (flit.vc >= NumVcs) begin
      fail($sformatf("output %0d sends on VC %0d", port, flit.vc));
      return;
    end

    // Count the flit against the receiver buffer
    if (outstanding[port][flit.vc] >= VcDepth)
      fail($sformatf("output %0d VC %0d sent a flit without a credit", port, flit.vc));
    outstanding[port][flit.vc]++;
    flits_sent_out[port][flit.vc]++;
    extra = chance(extra_delay_percent) ? pick(extra_delay_max + 1) : 0;
    credit_queue[port].push_back('{due: now + credit_delay + extra, vc: flit.vc});
    cum_out_flits++;
    port_flits[port]++;
    vc_flits[port][flit.vc]++;
    last_progress = now;

    // Find the packet
    id = int'(flit.payload[63:32]);
    index = int'(flit.payload[71:64]);
    if (trace)
      $display(
          "[%0d] out %0d: VC %0d packet %0d flit %0d%s%s route %h",
          now,
          port,
          flit.vc,
          id,
          index,
          flit.head ? " head" : "",
          flit.tail ? " tail" : "",
          flit.route
      );
    if (flit.head && open_packet[port][flit.vc] >= 0)
      fail($sformatf(
           "head on output %0d VC %0d interleaved into open packet %0d",
           port,
           flit.vc,
           open_packet[port][flit.vc]
           ));
    if (!flit.head && open_packet[port][flit.vc] != id) begin
      fail($sformatf(
           "body flit of packet %0d on output %0d VC %0d, open packet is %0d",
           id,
           port,
           flit.vc,
           open_packet[port][flit.vc]
           ));
      return;
    end
    if (id < first_live_id || id >= packet_count) begin
      fail($sformatf("flit with unknown packet id %0d on output %0d", id, port));
      return;
    end
    if (packets[id].sink)
      fail($sformatf("flit of unroutable packet %0d left on port %0d", id, port));

    // Match the flit to the credit its input returned one cycle earlier
    source = packets[id].in_port;
    if (leaving_at[source] != now || leaving[source].id != id || leaving[source].index != index) begin
      fail($sformatf(
           "packet %0d flit %0d left on port %0d without its credit from input %0d one cycle before",
           id,
           index,
           port,
           source
           ));
    end else begin
      // Check a flit on a held output leaves one credit turn after its freed credit
      if (turn_check[port][flit.vc] && freed[port][flit.vc].size() > 0) begin
        expected =
            max_cycle(leaving[source].sent + HopLatency, freed[port][flit.vc][0] + CreditTurn);
        expected = max_cycle(expected, last_out[port][flit.vc] + 1);
        if (now != expected)
          fail($sformatf(
               "packet %0d flit %0d left output %0d VC %0d at %0d, sent at %0d, credit freed at %0d",
               id,
               index,
               port,
               flit.vc,
               now,
               leaving[source].sent,
               freed[port][flit.vc][0]
               ));
        void'(freed[port][flit.vc].pop_front());
        turn_checked++;
      end

      if (exact_flit_latency && now - leaving[source].sent != HopLatency)
        fail($sformatf(
             "packet %0d flit %0d took %0d cycles from input %0d to output %0d",
             id,
             index,
             now - leaving[source].sent,
             source,
             port
             ));
      leaving_at[source] = -1;
    end
    if (packets[id].done) fail($sformatf("packet %0d delivered twice", id));
    if (index != packets[id].flits_out)
      fail($sformatf(
           "packet %0d flit %0d out of order, expected %0d", id, index, packets[id].flits_out));
    if (flit.payload != make_payload(id, index, packets[id].dst))
      fail($sformatf("packet %0d flit %0d payload corrupted", id, index));
    if (flit.head != (index == 0) || flit.tail != (index == packets[id].length - 1))
      fail($sformatf(
           "packet %0d flit %0d has marks head %0b tail %0b", id, index, flit.head, flit.tail));
    if (flit.head) check_head(port, flit, id, now);

    // Advance the packet
    last_out[port][flit.vc] = now;
    packets[id].flits_out++;
    if (flit.tail) begin
      packets[id].done = 1'b1;
      packets[id].tail_out = now;
      open_packet[port][flit.vc] = -1;
      done_count++;
    end else begin
      open_packet[port][flit.vc] = id;
    end
  endtask

  // Match a route error report to the oldest sunk head

  task automatic check_route_err(longint now);
    int id;
    bit found;
    found = 1'b0;
    for (int i = 0; i < sink_queue.size(); i++) begin
      id = sink_queue[i];
      if (int'(route_err.in_port) == packets[id].in_port &&
          route_err.dst == packets[id].dst && route_err.rsp_class == rsp_class(
              packets[id].vc
          )) begin
        found = 1'b1;
        if (route_err.node != node_id)
          fail($sformatf("route error names node %0d, expected %0d", route_err.node, node_id));
        if (exact_report && now - packets[id].head_in != HopLatency)
          fail_once("report cycle", $sformatf(
                    "route error for packet %0d came %0d cycles after its head, expected %0d",
                    id,
                    now - packets[id].head_in,
                    HopLatency
                    ));
        packets[id].reported = 1'b1;
        sunk_count++;
        sink_queue.delete(i);
        last_progress = now;
        break;
      end
    end

    // Otherwise match the oldest flit sent on VC 6 or 7
    if (!found && bad_queue.size() > 0 && int'(route_err.in_port) == bad_queue[0].port &&
        route_err.dst == bad_queue[0].dst && route_err.rsp_class == 1'b1) begin
      found = 1'b1;
      if (route_err.node != node_id)
        fail($sformatf("route error names node %0d, expected %0d", route_err.node, node_id));
      if (now - bad_queue[0].sent != HopLatency)
        fail_once("bad VC report cycle", $sformatf(
                  "route error for the VC 6 or 7 flit on input %0d came %0d cycles after it, expected %0d",
                  bad_queue[0].port,
                  now - bad_queue[0].sent,
                  HopLatency
                  ));
      if (trace) $display("[%0d] route error for the flit on input %0d", now, bad_queue[0].port);
      void'(bad_queue.pop_front());
      bad_reported++;
      last_progress = now;
    end
    if (!found)
      fail($sformatf(
           "unexpected route error: input %0d destination %0d.%0d class %0d",
           route_err.in_port,
           route_err.dst.node,
           route_err.dst.port,
           route_err.rsp_class
           ));
  endtask

  // Match an allocation report to the oldest unreported adaptive head of its input and class

  task automatic check_report(int port, int report_class, longint now);
    int id;
    reports_checked++;
    if (!present[port] || !reports_from(port)) begin
      fail_once("report on port", $sformatf(
                "input %0d sends a class %0d report where none is specified", port, report_class));
      return;
    end
    if (report_expect[port][report_class].size() == 0) begin
      fail_once(
          "report without head", $sformatf(
          "input %0d sends a class %0d report with no unreported adaptive head", port, report_class
          ));
      return;
    end
    id = report_expect[port][report_class].pop_front();
    packets[id].report_at = now;
    if (trace)
      $display("[%0d] report from input %0d class %0d for packet %0d", now, port, report_class, id);
    if (now < packets[id].report_earliest)
      fail_once("early report", $sformatf(
                "packet %0d on input %0d reported at %0d, before it could be allocated at %0d",
                id,
                port,
                now,
                packets[id].report_earliest
                ));
    if (packets[id].sink && packets[id].head_credit_at != now)
      fail_once("sink report", $sformatf(
                "unroutable packet %0d on input %0d reported at %0d, its head sunk at %0d",
                id,
                port,
                now,
                packets[id].head_credit_at
                ));
    if (packets[id].ap_eject && packets[id].tail_credit_at != now)
      fail_once("access point report", $sformatf(
                "packet %0d to access point %0d reported at %0d, its tail freed at %0d",
                id,
                packets[id].dst.port,
                now,
                packets[id].tail_credit_at
                ));
    if (!packets[id].ap_eject && packets[id].head_credit_at >= 0 && packets[id].head_credit_at != now)
      fail_once("late report", $sformatf(
                "packet %0d on input %0d reported at %0d, after its head was freed at %0d",
                id,
                port,
                now,
                packets[id].head_credit_at
                ));
  endtask

  // Sample the outputs of one cycle

  task automatic observe(longint now);
    history_t back1;
    history_t back2;
    history_t back3;
    flit_record_t record;
    bit quiet;
    int freed_now[$];
    int id;

    // Check output flits and route errors
    for (int p = 0; p < NumPorts; p++) if (out_flit[p].valid) check_flit(p, out_flit[p], now);
    if (route_err.valid) check_route_err(now);

    // Check idle stayed low while an output VC held a packet whose tail is still to come
    if (idle_before === 1'b1 && now - reset_released_at >= 5) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (open_packet[p][v] >= 0 && packets[open_packet[p][v]].head_out <= now - 2)
            fail_once("idle open", $sformatf(
                      "idle_o was high while output %0d VC %0d held packet %0d, head out at %0d",
                      p,
                      v,
                      open_packet[p][v],
                      packets[open_packet[p][v]].head_out
                      ));
        end
      end
    end

    idle_before = idle;

    // Check every credit of the last cycle was followed by its flit
    for (int p = 0; p < NumPorts; p++) begin
      if (leaving_at[p] >= 0 && leaving_at[p] <= now) begin
        fail($sformatf(
             "input %0d returned the credit of packet %0d flit %0d, which did not leave a cycle later",
             p,
             leaving[p].id,
             leaving[p].index
             ));
        leaving_at[p] = -1;
      end
    end

    // Collect input credits
    for (int p = 0; p < NumPorts; p++) begin
      if (in_credit[p].valid) begin
        if (in_credit[p].vc >= NumVcs || !present[p]) begin
          fail($sformatf("input %0d returns a credit for VC %0d", p, in_credit[p].vc));
        end else begin
          send_credit[p][in_credit[p].vc]++;
          if (trace) $display("[%0d] credit from input %0d VC %0d", now, p, in_credit[p].vc);
          if (send_credit[p][in_credit[p].vc] > VcDepth)
            fail($sformatf("input %0d VC %0d returned a credit it does not owe", p, in_credit[p].vc
                 ));

          // Free the oldest flit of the VC, which must leave next cycle unless it is sunk
          if (in_fifo[p][in_credit[p].vc].size() == 0) begin
            fail($sformatf(
                 "input %0d VC %0d returned a credit before a flit arrived", p, in_credit[p].vc));
          end else begin
            record = in_fifo[p][in_credit[p].vc].pop_front();
            if (!packets[record.id].sink) begin
              leaving[p] = record;
              leaving_at[p] = now + 1;
            end
            if (record.index == 0) packets[record.id].head_credit_at = now;
            if (record.index == packets[record.id].length - 1)
              packets[record.id].tail_credit_at = now;
            freed_now.push_back(record.id);

            // A head behind the freed flit is allocated one cycle later at the earliest
            if (in_fifo[p][in_credit[p].vc].size() > 0 && in_fifo[p][in_credit[p].vc][0].index == 0)
              packets[in_fifo[p][in_credit[p].vc][0].id].report_earliest = max_cycle(
                  packets[in_fifo[p][in_credit[p].vc][0].id].report_earliest, now + 1
              );
          end
        end
        cum_in_credit++;
        last_progress = now;
      end
    end

    // Check the allocation reports of the router
    for (int p = 0; p < NumPorts; p++) begin
      if (in_credit[p].report === '0) continue;
      for (int c = 0; c < NumClasses; c++) begin
        if (in_credit[p].report[c] !== 1'b1) continue;
        check_report(p, c, now);
      end
    end

    // Check every freed head and access-point tail was reported by now
    foreach (freed_now[i]) begin
      id = freed_now[i];
      if (!packets[id].report_owed) continue;
      if (packets[id].ap_eject) begin
        if (packets[id].tail_credit_at == now && packets[id].report_at != now)
          fail_once("access point report", $sformatf(
                    "packet %0d to access point %0d: tail freed at %0d, report at %0d",
                    id,
                    packets[id].dst.port,
                    now,
                    packets[id].report_at
                    ));
      end else if (packets[id].head_credit_at == now && packets[id].report_at < 0) begin
        fail_once("missing report", $sformatf(
                  "packet %0d on input %0d VC %0d: head freed at %0d without an allocation report",
                  id,
                  packets[id].in_port,
                  packets[id].vc,
                  now
                  ));
      end
    end

    // Check the configuration response
    if (cfg_expect_valid[now%4]) begin
      if (cfg_rsp !== cfg_expect[now%4])
        fail($sformatf("configuration response %h, expected %h", cfg_rsp, cfg_expect[now%4]));
      cfg_expect_valid[now%4] = 1'b0;
    end else if (cfg_rsp !== '0) begin
      fail($sformatf("configuration response %h without a decoded access", cfg_rsp));
    end

    // Check the request-valid bits
    if (now - last_own_write > 3) begin
      for (int d = 0; d < int'(MaxNodes); d++) begin
        if (dest_valid[d] !== tables[node_id][d].req_valid)
          fail($sformatf(
               "dest_valid_o[%0d] is %b, table says %b",
               d,
               dest_valid[d],
               tables[node_id][d].req_valid
               ));
      end
    end

    // Check idle against what the router holds
    if (now - reset_released_at < 4) begin
      history[now%HistoryDepth] = '{cum_in_sent, cum_in_credit, cum_out_flits, cum_out_credit};
      return;
    end
    history[now%HistoryDepth] = '{cum_in_sent, cum_in_credit, cum_out_flits, cum_out_credit};
    back1 = history[(now-1)%HistoryDepth];
    back2 = history[(now-2)%HistoryDepth];
    back3 = history[(now-3)%HistoryDepth];
    if (idle === 1'b1 && back2.in_sent > back1.in_credit)
      fail("idle_o high while an input flit is buffered");
    if (idle === 1'b1 && back1.out_flits > back2.out_credit)
      fail("idle_o high while an output credit is outstanding");
    quiet = cum_in_sent == back3.in_credit && cum_out_flits == back3.out_credit;
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (current[p][v] >= 0 && next_flit[p][v] > 0) quiet = 1'b0;
        if (open_packet[p][v] >= 0) quiet = 1'b0;
      end
    end
    if (quiet && idle !== 1'b1) fail("idle_o low with nothing buffered");
  endtask

  // Start an adaptive head on a router link only by the rule an upstream router follows
  function automatic bit upstream_may_start(int port, cld_vc_t vc);
    if (free_upstream || vc_kind(vc) != 1 || !is_link_port(port)) return 1'b1;
    return send_credit[port][vc] == VcDepth || report_expect[port][rsp_class(vc)].size() == 0;
  endfunction

  // Drive the inputs of one cycle

  task automatic drive_cfg(longint now);
    cfg_access_t access;
    cld_cfgbus_req_t request;
    cld_cfgbus_rsp_t expected;
    int dest;
    request = '0;
    request.drain = drain;
    request.patience = patience;
    if (cfg_queue.size() > 0) begin
      access = cfg_queue.pop_front();
      request.valid = 1'b1;
      request.write = access.write;
      request.node = cld_node_t'(access.node);
      request.offset = CfgOffsetWidth'(access.offset);
      request.wdata = access.wdata;
      expected = '0;
      dest = access.offset / 4;

      // Update the table model and predict the answer
      if (access.offset < 12'h100) begin
        if (access.write) tables[access.node][dest] = access.wdata[TableEntryWidth-1:0];
        if (access.node == int'(node_id)) begin
          expected.ack = 1'b1;
          if (!access.write) expected.rdata = {20'h0, tables[access.node][dest]};
          if (access.write) last_own_write = now;
        end
      end
      cfg_expect[(now+1)%4] = expected;
      cfg_expect_valid[(now+1)%4] = 1'b1;
      last_progress = now;
    end
    cfg_req <= request;
  endtask

  task automatic drive_credits(longint now);
    cld_credit_t credit;
    report_due_t entry;
    bit forced;
    for (int p = 0; p < NumPorts; p++) begin
      credit = '0;
      for (int i = 0; i < credit_queue[p].size(); i++) begin
        if (credit_queue[p][i].due <= now &&
            (!hold[p][credit_queue[p][i].vc] || allowance[p][credit_queue[p][i].vc] > 0)) begin
          credit.valid = 1'b1;
          credit.vc = credit_queue[p][i].vc;
          if (hold[p][credit.vc]) begin
            allowance[p][credit.vc]--;
            freed[p][credit.vc].push_back(now);
          end
          released_at[p][credit.vc] = now;
          credit_queue[p].delete(i);
          outstanding[p][credit.vc]--;
          credits_back[p][credit.vc]++;
          if (outstanding[p][credit.vc] == 0) empty_since[p][credit.vc] = now;
          cum_out_credit++;
          break;
        end
      end

      // Report the oldest unreported head when due, and at the latest with its own credit
      for (int c = 0; c < NumClasses; c++) begin
        if (report_queue[p][c].size() == 0) continue;
        entry  = report_queue[p][c][0];
        forced = credits_back[p][class_vc(c==1, 1)] > entry.ordinal;
        if (forced || (!hold_report[p][c] && entry.due <= now)) begin
          credit.report[c] = 1'b1;
          void'(report_queue[p][c].pop_front());
          reports_back[p][c]++;
          reports_caught_at[p][c] = now;
          packets[entry.id].report_in_at = now;
          if (trace)
            $display("[%0d] report to output %0d class %0d for packet %0d", now, p, c, entry.id);
        end
      end

      // Drive stray report bits on the interface links and absent ports, which the router ignores
      if (report_noise && !is_link_port(p)) credit.report = NumClasses'(next_random());
      out_credit[p] <= credit;
    end
  endtask

  task automatic drive_flits(longint now);
    cld_flit_t flit;
    int candidates[$];
    int vc;
    int id;
    int index;
    bit blocked[NumVcs];
    int bad_port;
    bit sink_head;
    bad_flit_t bad_now[$];
    cld_flit_t drive[NumPorts];
    bad_port  = (bad_rate > 0 && pick(1000) < bad_rate) ? pick(NumPorts) : -1;
    sink_head = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      flit = '0;

      // Drive noise into absent ports, which the router must ignore
      if (!present[p]) begin
        if (noise && chance(30)) begin
          for (int word = 0; word < $bits(cld_flit_t) / 32 + 1; word++)
          flit = {flit, 32'(next_random())};
          flit.valid = 1'b1;
        end
        drive[p] = flit;
        continue;
      end

      // Start waiting packets on free VCs, in order per VC
      for (int v = 0; v < NumVcs; v++) begin
        blocked[v] = current[p][v] >= 0;
      end
      for (int i = 0; i < pending[p].size(); i++) begin
        id = pending[p][i];
        if (!blocked[packets[id].vc] && packets[id].ready_at <= now) begin
          current[p][packets[id].vc]   = id;
          next_flit[p][packets[id].vc] = 0;
          pending[p].delete(i);
          i--;
        end
        blocked[packets[id].vc] = 1'b1;
      end

      // Pick a VC with a flit and a credit
      candidates.delete();
      for (int v = 0; v < NumVcs; v++) begin
        if (current[p][v] >= 0 && send_credit[p][v] > 0 && now >= next_send[p][v] &&
            (next_flit[p][v] == 0 || now >= packets[current[p][v]].body_at) &&
            (next_flit[p][v] != 0 || upstream_may_start(
                p, cld_vc_t'(v)
            )))
          candidates.push_back(v);
      end
      if (candidates.size() > 0 && pick(1000) < send_rate) begin
        vc = candidates[pick(candidates.size())];
        foreach (candidates[i]) if (candidates[i] == last_vc[p] && chance(50)) vc = last_vc[p];

        // Send express first, as an upstream router would
        foreach (candidates[i]) if (vc_kind(cld_vc_t'(candidates[i])) == 2) vc = candidates[i];
        id = current[p][vc];
        index = next_flit[p][vc];
        flit.valid = 1'b1;
        flit.vc = cld_vc_t'(vc);
        flit.head = index == 0;
        flit.tail = index == packets[id].length - 1;
        flit.payload = make_payload(id, index, packets[id].dst);

        // Give router links the upstream route and other ports noise
        if (reads_own_table(p)) flit.route = cld_route_t'(next_random());
        else if (flit.head) begin
          // Spread the express stamps so that heads meet at every lateness level
          flit.route = upstream_route(packets[id].dst, packets[id].vc);
          flit.route.due = cld_due_t'(id * 37);

          // Stamp every head the same number of cycles late where a test asks for it
          if (due_lateness >= 0)
            flit.route.due = cld_due_t'(now - reset_released_at - due_lateness);
          packets[id].due_in = flit.route.due;
        end else begin
          flit.route = cld_route_t'(next_random());
        end
        if (flit.head) begin
          packets[id].head_in = now;
          if (packets[id].sink) sink_queue.push_back(id);
          if (packets[id].sink) sink_head = 1'b1;

          // Expect a report for every adaptive head
          if (vc_kind(flit.vc) == 1 && reports_from(p)) begin
            if (in_fifo[p][vc].size() > 0 && is_link_port(p)) reuse_sends++;
            packets[id].report_owed = 1'b1;
            packets[id].ap_eject = access_point_here(packets[id].dst) && !packets[id].sink;
            packets[id].report_earliest = now + 2;
            report_expect[p][rsp_class(flit.vc)].push_back(id);
          end
        end
        if (flit.tail) packets[id].tail_in = now;
        in_fifo[p][vc].push_back('{id: id, index: index, sent: now});
        next_send[p][vc] = now + packets[id].gap;
        if (trace)
          $display(
              "[%0d] in %0d: VC %0d packet %0d flit %0d%s%s route %h credits %0d",
              now,
              p,
              vc,
              id,
              index,
              flit.head ? " head" : "",
              flit.tail ? " tail" : "",
              flit.route,
              send_credit[p][vc]
          );
        send_credit[p][vc]--;
        last_vc[p] = vc;
        cum_in_sent++;
        if (flit.tail) current[p][vc] = -1;
        else next_flit[p][vc]++;
      end
      drive[p] = flit;
    end

    // Send flits on VC 6 or 7 where no packet flit goes
    // Random ones wait while a sunk head is unreported, because a head sunk under load may
    // meet them in any later cycle. Directed ones are sent at zero load.
    if (sink_queue.size() > 0) bad_port = -1;
    for (int p = 0; p < NumPorts; p++) begin
      if (present[p] && !drive[p].valid && (p == bad_port || now == bad_all_at)) begin
        for (int word = 0; word < $bits(cld_flit_t) / 32 + 1; word++)
        drive[p] = {drive[p], 32'(next_random())};
        drive[p].valid = 1'b1;
        drive[p].vc = cld_vc_t'(NumVcs + pick(2));
        bad_now.push_back('{port: p, dst: cld_endpoint_t'(drive[p].payload[EndpointWidth-1:0]),
                          sent: now});
        bad_sent++;
        if (trace) $display("[%0d] in %0d: flit on VC %0d", now, p, drive[p].vc);
      end
      in_flit[p] <= drive[p];
    end

    // Expect one report per cycle, none beside a sunk head, else the lowest port's
    if (bad_now.size() > 0) begin
      if (!sink_head) bad_queue.push_back(bad_now[0]);
      bad_hidden += bad_now.size() - (sink_head ? 0 : 1);
    end
  endtask

  // Print what is still waiting

  task automatic dump_state();
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (current[p][v] >= 0 || send_credit[p][v] != VcDepth)
          $display(
              "  input %0d VC %0d: packet %0d at flit %0d, %0d credits",
              p,
              v,
              current[p][v],
              next_flit[p][v],
              send_credit[p][v]
          );
        if (outstanding[p][v] != 0 || open_packet[p][v] >= 0)
          $display(
              "  output %0d VC %0d: %0d flits without credit, open packet %0d",
              p,
              v,
              outstanding[p][v],
              open_packet[p][v]
          );
      end
      if (pending[p].size() > 0) $display("  input %0d: %0d packets waiting", p, pending[p].size());
      for (int c = 0; c < NumClasses; c++) begin
        if (report_expect[p][c].size() > 0)
          $display(
              "  input %0d class %0d: %0d heads unreported, first packet %0d",
              p,
              c,
              report_expect[p][c].size(),
              report_expect[p][c][0]
          );
        if (report_queue[p][c].size() > 0)
          $display(
              "  output %0d class %0d: %0d reports owed, first packet %0d",
              p,
              c,
              report_queue[p][c].size(),
              report_queue[p][c][0].id
          );
      end
    end
    foreach (sink_queue[i]) $display("  unreported unroutable packet %0d", sink_queue[i]);
    for (int i = first_live_id; i < packet_count; i++) begin
      if (packets[i].head_in >= 0 && !packets[i].done && !packets[i].sink)
        $display(
            "  packet %0d from input %0d VC %0d to %0d.%0d, exits %b, head in at %0d, %0d flits out",
            i,
            packets[i].in_port,
            packets[i].vc,
            packets[i].dst.node,
            packets[i].dst.port,
            exits_here(
                packets[i].dst, packets[i].vc
            ),
            packets[i].head_in,
            packets[i].flits_out
        );
    end
  endtask

  // Hold and free downstream credits at random

  task automatic throttle_credits();
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumClasses; c++)
      if (report_throttle > 0 && pick(1000) < report_throttle)
        hold_report[p][c] = !hold_report[p][c];
    end
    if (throttle == 0) return;
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) if (pick(1000) < throttle) hold[p][v] = !hold[p][v];
    end
  endtask

  // Run the links every cycle

  always @(posedge clk) begin
    if (!rst_n) begin
      if (cycle - reset_started_at > 1) check_reset_outputs();
      cycle++;
      cfg_req <= '{drain: drain, patience: patience, default: '0};
      in_flit <= '0;
      out_credit <= '0;
    end else begin
      observe(cycle);
      cycle++;
      drive_cfg(cycle);
      throttle_credits();
      drive_credits(cycle);
      drive_flits(cycle);
      if (cycle - last_progress > StallLimit && !all_quiet()) begin
        dump_state();
        $display("FAIL %s: no progress for %0d cycles", test_name, StallLimit);
        $fatal(1);
      end
      if (cycle > CycleLimit) begin
        $display("FAIL %s: cycle limit reached", test_name);
        $fatal(1);
      end
    end
  end

  // Program tasks

  function automatic bit all_quiet();
    if (cfg_queue.size() > 0 || sink_queue.size() > 0 || bad_queue.size() > 0) return 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (pending[p].size() > 0) return 1'b0;
      for (int v = 0; v < NumVcs; v++) begin
        if (current[p][v] >= 0 || send_credit[p][v] != VcDepth) return 1'b0;
        if (outstanding[p][v] != 0 || open_packet[p][v] >= 0) return 1'b0;
      end
    end
    return done_count + sunk_count == packet_count - first_live_id;
  endfunction

  task automatic run_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_quiet(string step);
    longint start;
    start = cycle;
    while (!all_quiet()) begin
      @(negedge clk);
      if (cycle - start > 50000) begin
        $display("FAIL %s: %s did not finish", test_name, step);
        $fatal(1);
      end
    end
    run_cycles(4);
  endtask

  task automatic cfg_access(bit write, int node, int offset, logic [RegWidth-1:0] wdata);
    cfg_queue.push_back('{write: write, node: node, offset: offset, wdata: wdata});
  endtask

  task automatic cfg_flush();
    while (cfg_queue.size() > 0) @(negedge clk);
    run_cycles(4);
  endtask

  task automatic write_entry(int node, int dest, cld_table_entry_t entry);
    cfg_access(1'b1, node, dest * 4, {20'h0, entry});
  endtask

  function automatic int send_packet(int in_port, cld_vc_t vc, cld_endpoint_t dst, int length,
                                     longint ready_at = 0);
    int id;
    id = packet_count++;
    packets[id] = '{
        in_port: in_port,
        vc: vc,
        dst: dst,
        length: length,
        ready_at: ready_at,
        gap: 1,
        body_at: 0,
        head_in: -1,
        head_out: -1,
        due_in: '0,
        tail_in: -1,
        tail_out: -1,
        sink: unroutable_here(dst, vc),
        reported: 1'b0,
        done: 1'b0,
        out_port: -1,
        out_vc: '0,
        flits_out: 0,
        report_owed: 1'b0,
        ap_eject: 1'b0,
        report_earliest: -1,
        report_at: -1,
        head_credit_at: -1,
        tail_credit_at: -1,
        report_in_at: -1
    };
    pending[in_port].push_back(id);
    return id;
  endfunction

  function automatic cld_endpoint_t endpoint(int node, int port);
    cld_endpoint_t dst;
    dst.node = cld_node_t'(node);
    dst.port = cld_port_t'(port);
    return dst;
  endfunction

  // Tables

  function automatic int random_link_port();
    int ports[$];
    for (int d = 0; d < NumDirs; d++) if (is_link_port(d)) ports.push_back(d);
    return ports[pick(ports.size())];
  endfunction

  function automatic logic [NumDirs-1:0] link_mask();
    logic [NumDirs-1:0] mask;
    for (int d = 0; d < NumDirs; d++) mask[d] = is_link_port(d);
    return mask;
  endfunction

  function automatic cld_table_entry_t routable_entry();
    cld_table_entry_t entry;
    entry.req_valid  = 1'b1;
    entry.rsp_valid  = 1'b1;
    entry.req_escape = cld_port_t'(random_link_port());
    entry.rsp_escape = cld_port_t'(random_link_port());
    entry.adaptive   = NumDirs'(next_random()) & link_mask();
    return entry;
  endfunction

  // Spoil one part of an entry so that one class or both become unroutable
  function automatic cld_table_entry_t broken_entry();
    cld_table_entry_t entry;
    entry = routable_entry();
    case (pick(
        4
    ))
      0: entry.req_valid = 1'b0;
      1: entry.rsp_valid = 1'b0;
      2: entry.req_escape = cld_port_t'(PortLocal + pick(4));
      default: entry.adaptive = entry.adaptive | ~link_mask();
    endcase
    return entry;
  endfunction

  // Load this router, its neighbours and two other nodes
  task automatic load_tables(int broken_percent);
    int nodes[$];
    int next_node;
    cld_table_entry_t entry;
    drain = 1'b1;
    nodes.push_back(node_id);
    for (int d = 0; d < NumDirs; d++) begin
      next_node = neighbour(CFG, int'(node_id), d);
      if (next_node >= 0 && node_live(CFG, next_node)) nodes.push_back(next_node);
    end
    nodes.push_back((int'(node_id) + 2) % int'(MaxNodes));
    nodes.push_back((int'(node_id) + 16) % int'(MaxNodes));
    foreach (nodes[i]) begin
      for (int dest = 0; dest < int'(MaxNodes); dest++) begin
        if (nodes[i] == int'(node_id)) begin
          entry = chance(broken_percent) && dest != int'(node_id) ? broken_entry() :
              routable_entry();
        end else begin
          entry = cld_table_entry_t'(next_random());
        end
        write_entry(nodes[i], dest, entry);
      end
    end
    cfg_flush();
    drain = 1'b0;
  endtask

  // Pick a destination that does not turn back to its input
  function automatic cld_endpoint_t pick_destination(int in_port, cld_vc_t vc, bit allow_sink);
    cld_endpoint_t dst;
    logic [NumPorts-1:0] exits;
    int ejection[$];
    for (int attempt = 0; attempt < 50; attempt++) begin
      dst.node = cld_node_t'(pick(num_nodes(CFG)));
      if (!node_live(CFG, dst.node)) continue;
      if (dst.node == node_id) begin
        ejection.delete();
        for (int p = 0; p < NumPorts; p++)
        if (is_ejection(p) && p != in_port) ejection.push_back(p);
        if (ejection.size() == 0) continue;
        dst.port = cld_port_t'(ejection[pick(ejection.size())]);
      end else begin
        dst.port = cld_port_t'(chance(80) ? PortLocal : pick(NumDirs));
      end
      if (unroutable_here(dst, vc)) begin
        if (allow_sink) return dst;
        continue;
      end
      exits = exits_here(dst, vc);
      if (exits[in_port] == 1'b0) return dst;
    end
    return endpoint(node_id, in_port == PortLocal ? PortNorth : PortLocal);
  endfunction

  // Straps and reset

  task automatic set_node(int node);
    node_id = cld_node_t'(node);
    present = port_present(CFG, node);
    region  = port_region(CFG, node);
    $display("[%0d] router at node %0d (x %0d, y %0d), ports present %b, facing a region %b",
             cycle, node, node_x(CFG, node), node_y(CFG, node), present, region);
  endtask

  task automatic apply_reset(int length);
    rst_n = 1'b0;
    reset_started_at = cycle;
    run_cycles(length);
    clear_links();
  endtask

  task automatic release_reset();
    rst_n = 1'b1;
    reset_released_at = cycle;
  endtask

  function automatic int first_input_port();
    for (int p = 0; p < NumPorts; p++) if (present[p]) return p;
    return PortLocal;
  endfunction

  // Tests

  task automatic test_readback();
    int neighbours[$];
    int next_node;
    logic [RegWidth-1:0] value;
    $display("[%0d] write and read back every own entry", cycle);
    drain = 1'b1;
    for (int dest = 0; dest < int'(MaxNodes); dest++) begin
      value = next_random();
      cfg_access(1'b1, node_id, dest * 4, value);
      cfg_access(1'b0, node_id, dest * 4, 0);
    end
    for (int dest = 0; dest < int'(MaxNodes); dest++) cfg_access(1'b0, node_id, dest * 4, 0);
    cfg_flush();

    $display("[%0d] write neighbour and distant copies, expect no answer", cycle);
    for (int d = 0; d < NumDirs; d++) begin
      next_node = neighbour(CFG, int'(node_id), d);
      if (next_node >= 0) neighbours.push_back(next_node);
    end
    neighbours.push_back((int'(node_id) + 9) % int'(MaxNodes));
    foreach (neighbours[i]) begin
      for (int dest = 0; dest < int'(MaxNodes); dest += 7) begin
        cfg_access(1'b1, neighbours[i], dest * 4, next_random());
        cfg_access(1'b0, neighbours[i], dest * 4, 0);
      end
    end
    cfg_flush();

    $display("[%0d] access offsets outside the table, expect no answer", cycle);
    foreach (neighbours[i]) begin
      cfg_access(1'b1, node_id, 12'h100 + 4 * i, next_random());
      cfg_access(1'b0, node_id, 12'h100 + 4 * i, 0);
    end
    cfg_access(1'b1, node_id, int'(OffsetNiCtrl), 32'h1);
    cfg_access(1'b0, node_id, int'(OffsetNiCtrl), 0);
    cfg_access(1'b0, node_id, int'(OffsetApTable), 0);
    cfg_access(1'b0, node_id, 12'hffc, 0);
    cfg_flush();

    $display("[%0d] read every own entry again", cycle);
    for (int dest = 0; dest < int'(MaxNodes); dest++) cfg_access(1'b0, node_id, dest * 4, 0);
    cfg_flush();
    drain = 1'b0;
  endtask

  task automatic test_zero_load();
    cld_endpoint_t dst;
    int count;
    load_tables(0);
    check_zero_load_port = 1'b1;
    for (int v = 0; v < NumVcs; v++) exact_latency[v] = 1'b1;
    count = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (!present[p]) continue;
      $display("[%0d] single packets from input %0d", cycle, p);
      for (int v = 0; v < NumVcs; v++) begin
        for (int i = 0; i < 6; i++) begin
          dst = pick_destination(p, cld_vc_t'(v), 1'b0);
          void'(send_packet(p, cld_vc_t'(v), dst, (i % 2 == 0) ? 1 : 5));
          wait_quiet("zero-load packet");
          count++;
        end
      end
    end
    $display("[%0d] %0d packets checked at %0d cycles per router", cycle, count, HopLatency);
  endtask

  // Make reports late at random unless the test list sets the lateness
  task automatic random_reports();
    if ($test$plusargs("report_percent")) return;
    report_late_percent = 40;
    report_delay_max = 8;
    report_tail_percent = 20;
  endtask

  task automatic test_random(int total, int broken_percent, int phases);
    int port;
    cld_vc_t vc;
    int vcs[$];
    int length;
    for (int v = 0; v < NumVcs; v++) if (vc_mask[v]) vcs.push_back(v);
    random_reports();
    $display("[%0d] random traffic: %0d packets, send rate %0d per mille, credit delay up to %0d",
             cycle, total, send_rate, extra_delay_max);
    $display("[%0d] reports late in %0d%% of heads by up to %0d cycles, with the tail in %0d%%",
             cycle, report_late_percent, report_delay_max, report_tail_percent);
    for (int i = 0; i < total; i++) begin

      // Drain and rewrite the tables at the start of each phase
      if (i % (total / phases) == 0) begin
        wait_quiet("random traffic phase");
        $display("[%0d] load new tables", cycle);
        load_tables(broken_percent);
      end

      do port = pick(NumPorts); while (!present[port] || !port_mask[port]);
      vc = cld_vc_t'(vcs[pick(vcs.size())]);
      length = 1 + pick(5);
      void'(send_packet(port, vc, pick_destination(port, vc, broken_percent > 0), length));

      // Read a table entry under traffic
      if (i % 50 == 0) cfg_access(1'b0, node_id, 4 * pick(MaxNodes), 0);
      if (i % 64 == 63) begin
        while (pending[port].size() > 40) @(negedge clk);
      end
      if (i % 1000 == 999)
        $display(
            "[%0d] %0d packets queued, %0d delivered, %0d sunk",
            cycle,
            i + 1,
            done_count,
            sunk_count
        );
      if (i % 500 == 250) begin
        patience = PatienceWidth'(1 + pick(10));
        extra_delay_percent = pick(60);
        if (!$test$plusargs("report_percent")) report_late_percent = pick(80);
      end
    end
    wait_quiet("random traffic");
    $display("[%0d] %0d delivered, %0d sunk", cycle, done_count, sunk_count);
  endtask

  // Stream 5-flit packets from the west input to the east output on one VC
  task automatic test_stream(cld_vc_t vc, int length, int min_rate, int max_rate);
    int warmup;
    int window;
    longint flits_before;
    longint rate;
    cld_table_entry_t entry;
    int dest;
    dest = neighbour(CFG, neighbour(CFG, int'(node_id), PortEast), PortEast);
    load_tables(0);
    drain = 1'b1;
    entry = '{
        adaptive: 4'b0010,
        rsp_escape: PortEast,
        rsp_valid: 1'b1,
        req_escape: PortEast,
        req_valid: 1'b1
    };
    write_entry(node_id, dest, entry);
    cfg_flush();
    drain = 1'b0;
    warmup = 200;
    window = 4000;
    extra_delay_max = 0;
    extra_delay_percent = 0;
    send_rate = 1000;
    for (int i = 0; i < (warmup + window) / length + 50; i++)
      void'(send_packet(PortWest, vc, endpoint(dest, PortLocal), length));
    run_cycles(warmup);
    flits_before = port_flits[PortEast];
    run_cycles(window);
    rate = (port_flits[PortEast] - flits_before) * 1000 / window;
    $display(
        "[%0d] VC %0d stream of %0d-flit packets: %0d flits per 1000 cycles on the east link (VC 0-5: %0d %0d %0d %0d %0d %0d)",
        cycle, vc, length, rate, vc_flits[PortEast][0], vc_flits[PortEast][1],
        vc_flits[PortEast][2], vc_flits[PortEast][3], vc_flits[PortEast][4], vc_flits[PortEast][5]);
    if (rate < min_rate || rate > max_rate)
      fail($sformatf("stream rate %0d per 1000 cycles outside %0d to %0d", rate, min_rate, max_rate
           ));

    // Check an adaptive stream stays on its VC, because no head waits out its patience
    if (vc_kind(vc) == 1 && vc_flits[PortEast][class_vc(rsp_class(vc), 0)] != 0)
      fail($sformatf(
           "%0d flits of the adaptive stream fell back to escape",
           vc_flits[PortEast][class_vc(
               rsp_class(vc), 0
           )]
           ));
    wait_quiet("stream");
  endtask

  // Keep the east link busy with best-effort packets and check express never waits
  task automatic test_express_priority(int express_count);
    cld_table_entry_t entry;
    int dest;
    longint flits_before;
    longint start;
    longint rate;
    dest = neighbour(CFG, neighbour(CFG, int'(node_id), PortEast), PortEast);
    load_tables(0);
    drain = 1'b1;
    entry = '{
        adaptive: 4'b0010,
        rsp_escape: PortEast,
        rsp_valid: 1'b1,
        req_escape: PortEast,
        req_valid: 1'b1
    };
    write_entry(node_id, dest, entry);
    cfg_flush();
    drain = 1'b0;
    extra_delay_max = 0;
    extra_delay_percent = 0;
    send_rate = 1000;
    exact_latency[VcReqExpress] = 1'b1;
    exact_latency[VcRspExpress] = 1'b1;
    for (int i = 0; i < express_count; i++) begin
      void'(send_packet(PortWest, VcReqEscape, endpoint(dest, PortLocal), 5));
      void'(send_packet(PortWest, VcReqAdaptive, endpoint(dest, PortLocal), 5));
      void'(send_packet(PortSouth, VcRspEscape, endpoint(dest, PortLocal), 5));
      void'(send_packet(PortSouth, VcRspAdaptive, endpoint(dest, PortLocal), 5));
      void'(send_packet(PortNorth, VcReqAdaptive, endpoint(dest, PortLocal), 5));
    end
    run_cycles(100);
    flits_before = port_flits[PortEast];
    start = cycle;
    $display("[%0d] inject %0d express packets under best-effort load", cycle, express_count);
    for (int i = 0; i < express_count; i++) begin
      void'(send_packet(
          PortNorth,
          (i % 2 == 0) ? VcReqExpress : VcRspExpress,
          endpoint(
              dest, PortLocal
          ),
          1,
          cycle + 6 * i
      ));
      void'(send_packet(
          PortLocal,
          (i % 2 == 0) ? VcRspExpress : VcReqExpress,
          endpoint(
              dest, PortLocal
          ),
          1,
          cycle + 6 * i + 3
      ));
    end
    run_cycles(6 * express_count);
    rate = (port_flits[PortEast] - flits_before) * 1000 / (cycle - start);
    $display("[%0d] east link carried %0d flits per 1000 cycles", cycle, rate);
    if (rate < 950) fail($sformatf("east link not saturated (%0d per 1000 cycles)", rate));
    wait_quiet("express under load");
  endtask

  // Send a second express head at an express VC held by a slow packet
  task automatic test_express_contention(int rounds);
    cld_table_entry_t entry;
    int dest;
    int holder;
    dest = neighbour(CFG, neighbour(CFG, int'(node_id), PortEast), PortEast);
    load_tables(0);
    drain = 1'b1;
    entry = '{
        adaptive: 4'b0010,
        rsp_escape: PortEast,
        rsp_valid: 1'b1,
        req_escape: PortEast,
        req_valid: 1'b1
    };
    write_entry(node_id, dest, entry);
    cfg_flush();
    drain = 1'b0;
    send_rate = 300;
    for (int i = 0; i < rounds; i++) begin
      $display("[%0d] round %0d: 5-flit express packet from the west, express head from the north",
               cycle, i);
      holder = send_packet(PortWest, (i % 2 == 0) ? VcReqExpress : VcRspExpress,
                           endpoint(dest, PortLocal), 5);
      while (packets[holder].head_in < 0) @(negedge clk);
      void'(send_packet(
          PortNorth,
          (i % 2 == 0) ? VcReqExpress : VcRspExpress,
          endpoint(
              dest, PortLocal
          ),
          1 + pick(
              3
          ),
          cycle + pick(
              3)
      ));
      wait_quiet("express contention");
    end
  endtask

  // Contend for one express output VC from every router input and time the output
  task automatic test_express_rate(int count, int lateness, int background, bit both_classes);
    cld_table_entry_t entry;
    int dest;
    int inputs[$];
    int first_id;
    int last_id[NumPorts];
    int busy_cycles;
    int gaps;
    int contenders;
    int waiting;
    int first_gap;
    longint flits_before;
    longint flits_now;
    longint previous_head;
    cld_vc_t vc;
    cld_vc_t packet_vc;
    bit started;
    string mix;
    dest = neighbour(CFG, neighbour(CFG, int'(node_id), PortEast), PortEast);
    load_tables(0);
    drain = 1'b1;
    entry = '{
        adaptive: 4'b0010,
        rsp_escape: PortEast,
        rsp_valid: 1'b1,
        req_escape: PortEast,
        req_valid: 1'b1
    };
    write_entry(node_id, dest, entry);
    cfg_flush();
    drain = 1'b0;
    for (int p = 0; p < NumDirs; p++) if (is_link_port(p) && p != PortEast) inputs.push_back(p);
    if (inputs.size() < 2 || !is_link_port(PortEast))
      fail($sformatf("node %0d has no east link with two other router inputs", node_id));

    // Return every credit in the cycle after its flit, so that one VC can send every cycle
    credit_delay = 1;
    extra_delay_percent = 0;
    send_rate = 1000;
    due_lateness = lateness;
    for (int round = 0; round < 2; round++) begin
      vc  = (round == 0) ? VcReqExpress : VcRspExpress;
      mix = both_classes ? " and the other class" : "";
      $display(
          "[%0d] round %0d: %0d express packets from each of %0d inputs on VC %0d%s, heads %0d cycles late, %0d%% best-effort beside them",
          cycle, round, count, inputs.size(), vc, mix, lateness, background);

      // Queue every packet at once, best-effort ones on other VCs of the same inputs
      first_id = packet_count;
      for (int i = 0; i < count; i++) begin
        foreach (inputs[k]) begin
          packet_vc = (both_classes && chance(50)) ? class_vc(!rsp_class(vc), 2) : vc;
          last_id[inputs[k]] =
              send_packet(inputs[k], packet_vc, endpoint(dest, PortLocal), 1 + pick(4));
          if (chance(background))
            void'(send_packet(
                inputs[k], class_vc(chance(50), pick(2)), endpoint(dest, PortLocal), 1 + pick(5)
            ));
        end
      end

      // Count the idle output cycles while two or more inputs have flits left
      started = 1'b0;
      busy_cycles = 0;
      gaps = 0;
      first_gap = -1;
      contenders = inputs.size();
      flits_before = vc_flits[PortEast][VcReqExpress] + vc_flits[PortEast][VcRspExpress];
      while (done_count < packet_count - first_live_id) begin
        @(negedge clk);
        flits_now = vc_flits[PortEast][VcReqExpress] + vc_flits[PortEast][VcRspExpress];
        if (flits_now > flits_before) started = 1'b1;
        if (started && contenders >= 2) begin
          busy_cycles++;
          if (flits_now == flits_before) begin
            gaps++;
            if (first_gap < 0) first_gap = int'(cycle);
          end
        end
        flits_before = flits_now;
        waiting = 0;
        foreach (inputs[k]) waiting += !packets[last_id[inputs[k]]].done;
        contenders = waiting;
      end
      $display(
          "[%0d] east link sent %0d express flits in %0d contended cycles, %0d without (%0d per 1000 cycles), first at %0d",
          cycle, busy_cycles - gaps, busy_cycles, gaps,
          busy_cycles > 0 ? (busy_cycles - gaps) * 1000 / busy_cycles : 0, first_gap);
      if (gaps > 0)
        fail($sformatf(
             "contended express output sent no express flit in %0d of %0d cycles", gaps, busy_cycles
             ));

      // Check the packets of each input VC left in order
      foreach (inputs[k]) begin
        for (int v = 0; v < NumVcs; v++) begin
          previous_head = -1;
          for (int id = first_id; id < packet_count; id++) begin
            if (packets[id].in_port != inputs[k] || packets[id].vc != v) continue;
            if (packets[id].head_out <= previous_head)
              fail($sformatf(
                   "packet %0d left input %0d VC %0d ahead of an earlier one", id, inputs[k], v));
            previous_head = packets[id].head_out;
          end
        end
      end
      wait_quiet("express rate");
    end
    credit_delay = CreditDelay;
    due_lateness = -1;
  endtask

  // Stream single-flit express packets from several inputs into one output and count its rate
  task automatic test_express_saturate(string plan, int min_rate, int max_rate, int lateness);
    cld_endpoint_t via[NumPorts];
    int source[$];
    cld_vc_t source_vc[$];
    int out_port;
    int warmup;
    int window;
    longint flits_before;
    longint rate;
    load_tables(0);
    plan_routes(via);
    extra_delay_percent = 0;
    send_rate = 1000;
    due_lateness = lateness;
    warmup = 50;
    window = 1000;
    case (plan)
      "alternating": begin
        out_port  = PortEast;
        source    = '{PortNorth, PortSouth, PortWest, PortLocal};
        source_vc = '{VcReqExpress, VcReqExpress, VcReqExpress, VcReqExpress};
      end
      "split_classes": begin
        out_port  = PortEast;
        source    = '{PortNorth, PortWest, PortSouth, PortLocal};
        source_vc = '{VcReqExpress, VcReqExpress, VcRspExpress, VcRspExpress};
      end
      "one_class": begin
        out_port  = PortEast;
        source    = '{PortNorth, PortWest, PortSouth, PortLocal};
        source_vc = '{VcReqExpress, VcReqExpress, VcReqExpress, VcReqExpress};
      end
      default: begin
        out_port  = PortLocal;
        source    = '{PortEast, PortWest, PortSouth, PortNorth};
        source_vc = '{VcReqExpress, VcReqExpress, VcRspExpress, VcRspExpress};
      end
    endcase
    $display("[%0d] single-flit express streams from %0d inputs into output %0d (%s)", cycle,
             source.size(), out_port, plan);

    // Queue more than the output can carry in the run
    for (int i = 0; i < warmup + window; i++) begin
      foreach (source[k]) begin
        if (plan != "alternating") void'(send_packet(source[k], source_vc[k], via[out_port], 1));

        // Alternate the class at each input, neighbouring inputs starting apart
        else if (i < 400)
          void'(send_packet(
              source[k], ((i + source[k]) % 2 == 0) ? VcReqExpress : VcRspExpress, via[out_port], 1
          ));
      end

      // Load the north and west inputs with express streams to other outputs
      if (plan == "two_class_ports") begin
        void'(send_packet(PortNorth, VcReqExpress, via[PortEast], 1));
        void'(send_packet(PortWest, VcRspExpress, via[PortNorth], 1));
      end
    end
    run_cycles(warmup);
    flits_before = vc_flits[out_port][VcReqExpress] + vc_flits[out_port][VcRspExpress];
    run_cycles(window);
    rate = (vc_flits[out_port][VcReqExpress] + vc_flits[out_port][VcRspExpress] - flits_before) *
        1000 / window;
    $display("[%0d] output %0d carried %0d express flits per 1000 cycles", cycle, out_port, rate);
    if (rate < min_rate || rate > max_rate)
      fail($sformatf("express rate %0d per 1000 cycles outside %0d to %0d", rate, min_rate, max_rate
           ));
    wait_quiet("express streams");
    due_lateness = -1;
  endtask

  // A head right behind a tail that waits for credits leaves in the cycle after the tail
  task automatic test_tail_then_head();
    cld_endpoint_t via[NumPorts];
    int first;
    int second;
    load_tables(0);
    plan_routes(via);
    extra_delay_percent = 0;
    send_rate = 1000;
    for (int start = 1; start <= 4; start++) begin
      $display(
          "[%0d] five-flit packet and a head on escape from the west, east credits held, freed from %0d cycles on",
          cycle, start);
      hold_port(PortEast, 1'b1);
      first  = send_packet(PortWest, VcReqEscape, via[PortEast], 5);
      second = send_packet(PortWest, VcReqEscape, via[PortEast], 1 + pick(3));
      wait_sent(second);
      run_cycles(8);
      if (packets[first].flits_out != VcDepth)
        fail($sformatf(
             "%0d flits of the first packet left on four credits", packets[first].flits_out));

      // Free one credit per cycle and time every flit against it
      turn_check[PortEast][VcReqEscape] = 1'b1;
      run_cycles(start - 1);
      for (int k = 0; k < VcDepth; k++) free_credit(PortEast, VcReqEscape);
      run_cycles(10);
      if (!packets[second].done || packets[second].head_out != packets[first].tail_out + 1)
        fail($sformatf(
             "head left %0d cycles after the tail before it",
             packets[second].head_out - packets[first].tail_out
             ));
      turn_check[PortEast][VcReqEscape] = 1'b0;
      hold_port(PortEast, 1'b0);
      wait_quiet("tail then head");
    end
    $display("[%0d] %0d flits timed against their freed credit", cycle, turn_checked);
  endtask

  // Leave the local adaptive VC without credits and time the fall-back to escape
  task automatic test_patience_eject(int value);
    int id;
    longint latency;
    cld_vc_t vc;
    load_tables(0);
    patience = PatienceWidth'(value);
    for (int c = 0; c < 2; c++) begin
      vc = class_vc(c == 1, 1);
      $display("[%0d] patience %0d, class %0d: use up the local adaptive credits", cycle, value, c);
      hold[PortLocal][vc] = 1'b1;
      for (int i = 0; i < VcDepth; i++) begin
        id = send_packet(PortWest, vc, endpoint(node_id, PortLocal), 1);
        run_cycles(8);
        if (!packets[id].done || packets[id].out_vc != vc)
          fail($sformatf("packet %0d did not eject on adaptive VC %0d", id, vc));
      end
      id = send_packet(PortWest, vc, endpoint(node_id, PortLocal), 1);
      run_cycles(value + 20);
      latency = packets[id].head_out - packets[id].head_in;
      $display("[%0d] blocked head left on VC %0d after %0d cycles", cycle, packets[id].out_vc,
               latency);
      if (!packets[id].done || packets[id].out_vc != class_vc(c == 1, 0))
        fail($sformatf("blocked adaptive head %0d did not fall back to escape", id));
      else if (latency != HopLatency + value)
        fail($sformatf(
             "fall-back after %0d cycles with patience %0d, expected %0d",
             latency,
             value,
             HopLatency + value
             ));
      hold[PortLocal][vc] = 1'b0;
      wait_quiet("patience release");
    end
  endtask

  // Route a destination two hops east through the east adaptive VC, with escape to the north
  task automatic reuse_route(output int dest);
    cld_table_entry_t entry;
    dest = neighbour(CFG, neighbour(CFG, int'(node_id), PortEast), PortEast);
    load_tables(0);
    drain = 1'b1;
    entry = '{
        adaptive: 4'b0010,
        rsp_escape: PortNorth,
        rsp_valid: 1'b1,
        req_escape: PortNorth,
        req_valid: 1'b1
    };
    write_entry(node_id, dest, entry);
    cfg_flush();
    drain = 1'b0;
    extra_delay_percent = 0;
    send_rate = 1000;
  endtask

  task automatic wait_out(int id);
    longint start;
    start = cycle;
    while (packets[id].tail_out < 0 && packets[id].head_out < 0) begin
      @(negedge clk);
      if (cycle - start > 2000) begin
        dump_state();
        $display("FAIL %s: packet %0d never left", test_name, id);
        $fatal(1);
      end
    end
  endtask

  task automatic wait_tail_out(int id);
    longint start;
    start = cycle;
    while (packets[id].tail_out < 0) begin
      @(negedge clk);
      if (cycle - start > 2000) begin
        dump_state();
        $display("FAIL %s: the tail of packet %0d never left", test_name, id);
        $fatal(1);
      end
    end
  endtask

  // Release a held report so that it is on the link in the given cycle
  task automatic release_report(int port, int report_class, longint at);
    if (at <= cycle) fail($sformatf("report release at %0d is not in the future", at));
    wait_until(at - 1);
    hold_report[port][report_class] = 1'b0;
  endtask

  // Check a waiting adaptive head took the east adaptive VC if it qualified before the
  // patience ran out, and otherwise the north escape VC when it ran out
  task automatic check_reuse_or_fall(int id, longint reuse_at, string step);
    longint fall_at;
    bit response;
    response = rsp_class(packets[id].vc);
    fall_at  = packets[id].head_in + HopLatency + patience;
    if (reuse_at <= fall_at) begin
      if (packets[id].out_port != PortEast || packets[id].out_vc != packets[id].vc ||
          packets[id].head_out != reuse_at)
        fail($sformatf(
             "%s: packet %0d left on port %0d VC %0d at %0d, expected the east adaptive VC at %0d",
             step,
             id,
             packets[id].out_port,
             packets[id].out_vc,
             packets[id].head_out,
             reuse_at
             ));
    end else if (packets[id].out_port != PortNorth || packets[id].out_vc != class_vc(
            response, 0
        ) || packets[id].head_out != fall_at) begin
      fail($sformatf(
           "%s: packet %0d left on port %0d VC %0d at %0d, expected the north escape VC at %0d",
           step,
           id,
           packets[id].out_port,
           packets[id].out_vc,
           packets[id].head_out,
           fall_at
           ));
    end
  endtask

  // Hold the east credits so that a second head can take the east adaptive VC only by the
  // report of the first, which comes at a growing lateness
  task automatic test_adaptive_reuse();
    int dest;
    int first;
    int second;
    int grants_before;
    longint reuse_at;
    cld_vc_t vc;
    reuse_route(dest);
    for (int c = 0; c < NumClasses; c++) begin
      vc = class_vc(c == 1, 1);
      for (int late = 0; late <= int'(patience) + 2; late++) begin
        $display("[%0d] class %0d: east credits held, report %0d cycles late, patience %0d", cycle,
                 c, late, patience);
        hold[PortEast][vc] = 1'b1;
        next_report_late = late;
        grants_before = reuse_grants;
        first = send_packet(PortWest, vc, endpoint(dest, PortLocal), 3, cycle + 2);
        second = send_packet(PortSouth, vc, endpoint(dest, PortLocal), 2, cycle + 3);
        wait_out(second);
        run_cycles(4);
        reuse_at = max_cycle(packets[second].head_in + HopLatency, packets[first].tail_out + 1);
        reuse_at = max_cycle(reuse_at, packets[first].report_in_at + RuleTurn);
        check_reuse_or_fall(second, reuse_at, "reuse behind a reported head");
        if (packets[second].out_vc == vc && reuse_grants != grants_before + 1)
          fail("the second packet took the adaptive VC, but not by its report");
        hold[PortEast][vc] = 1'b0;
        wait_quiet("adaptive reuse");
      end
    end
    $display("[%0d] %0d adaptive grants by report", cycle, reuse_grants);
    if (reuse_grants == 0) fail("no adaptive VC was granted by report");
  endtask

  // A head that arrives while a five-flit packet holds the east adaptive VC takes it
  // after the tail instead of falling back, for any patience that covers the hold
  task automatic test_reuse_window();
    int dest;
    int first;
    int second;
    int winner;
    int taken;
    longint reuse_at;
    cld_vc_t vc;
    reuse_route(dest);
    taken = 0;
    for (int c = 0; c < NumClasses; c++) begin
      vc = class_vc(c == 1, 1);
      for (int offset = 0; offset <= 4; offset++) begin
        $display("[%0d] class %0d: second head %0d cycles behind a five-flit packet, patience %0d",
                 cycle, c, offset, patience);
        first  = send_packet(PortWest, vc, endpoint(dest, PortLocal), 5, cycle + 2);
        second = send_packet(PortSouth, vc, endpoint(dest, PortLocal), 5, cycle + 2 + offset);
        wait_quiet("reuse window");

        // Swap two heads that arrived together, because the one that lost VC allocation waits
        if (packets[second].head_out < packets[first].head_out) begin
          winner = second;
          second = first;
          first  = winner;
        end
        reuse_at = max_cycle(packets[second].head_in + HopLatency, packets[first].tail_out + 1);
        check_reuse_or_fall(second, reuse_at, "reuse window");
        if (packets[second].out_vc == vc) taken++;
      end
    end
    $display("[%0d] %0d of 10 heads took the adaptive VC after the tail ahead", cycle, taken);
    if (patience >= 7 && taken != 10) fail("a head fell back with a patience that covers the hold");
  endtask

  // Keep the report of the first packet back, so the second falls back after its
  // patience and a third takes the adaptive VC once the report arrives
  task automatic test_reuse_outstanding();
    int dest;
    int first;
    int second;
    int third;
    longint report_at;
    cld_vc_t vc;
    reuse_route(dest);
    for (int c = 0; c < NumClasses; c++) begin
      vc = class_vc(c == 1, 1);
      for (int round = 0; round < 3; round++) begin
        $display("[%0d] class %0d: report held, east credits held, patience %0d", cycle, c,
                 patience);
        hold[PortEast][vc] = 1'b1;
        hold_report[PortEast][c] = 1'b1;
        first = send_packet(PortWest, vc, endpoint(dest, PortLocal), 3, cycle + 2);
        second = send_packet(PortSouth, vc, endpoint(dest, PortLocal), 1 + pick(3), cycle + 3);
        wait_tail_out(second);
        run_cycles(4);
        check_reuse_or_fall(second, CycleLimit, "report outstanding");
        if (packets[first].report_in_at >= 0) fail("the held report was sent");

        // Release the report while a third head waits for the VC
        third = send_packet(PortSouth, vc, endpoint(dest, PortLocal), 1, cycle + 2);
        report_at = cycle + 4 + round;
        release_report(PortEast, c, report_at);
        wait_out(third);
        run_cycles(2);
        check_reuse_or_fall(third, max_cycle(
                            packets[third].head_in + HopLatency, report_at + RuleTurn),
                            "report released");
        hold[PortEast][vc] = 1'b0;
        wait_quiet("report outstanding");
      end
    end
  endtask

  // A head whose adaptive VC is held by a packet stuck on credits waits out its patience
  task automatic test_patience_held();
    int dest;
    int first;
    int second;
    cld_vc_t vc;
    reuse_route(dest);
    for (int c = 0; c < NumClasses; c++) begin
      vc = class_vc(c == 1, 1);
      for (int round = 0; round < 3; round++) begin
        $display("[%0d] class %0d: five-flit packet holds the east adaptive VC, patience %0d",
                 cycle, c, patience);
        hold[PortEast][vc] = 1'b1;
        first = send_packet(PortWest, vc, endpoint(dest, PortLocal), 5, cycle + 2);
        second =
            send_packet(PortSouth, vc, endpoint(dest, PortLocal), 1 + pick(3), cycle + 3 + round);
        wait_tail_out(second);
        run_cycles(4);
        if (packets[first].tail_out >= 0)
          fail("the tail of the first packet left without a credit");
        check_reuse_or_fall(second, CycleLimit, "adaptive VC held");
        hold[PortEast][vc] = 1'b0;
        wait_quiet("adaptive VC held");
      end
    end
  endtask

  // Hold the reports of both classes and release one, which frees only its own class
  task automatic test_reuse_class_apart();
    int dest;
    int first[NumClasses];
    int second[NumClasses];
    longint report_at;
    reuse_route(dest);
    for (int freed_class = 0; freed_class < NumClasses; freed_class++) begin
      $display("[%0d] reports of both classes held, class %0d released", cycle, freed_class);
      for (int c = 0; c < NumClasses; c++) begin
        hold[PortEast][class_vc(c==1, 1)] = 1'b1;
        hold_report[PortEast][c] = 1'b1;
        first[c] =
            send_packet(PortWest, class_vc(c == 1, 1), endpoint(dest, PortLocal), 2, cycle + 2);
      end
      wait_tail_out(first[0]);
      wait_tail_out(first[1]);
      report_at = cycle + 4;
      for (int c = 0; c < NumClasses; c++)
      second[c] =
          send_packet(PortSouth, class_vc(c == 1, 1), endpoint(dest, PortLocal), 1, cycle + 2);
      release_report(PortEast, freed_class, report_at);
      wait_tail_out(second[0]);
      wait_tail_out(second[1]);
      run_cycles(2);
      for (int c = 0; c < NumClasses; c++)
      check_reuse_or_fall(second[c], (c == freed_class) ? max_cycle(
                          packets[second[c]].head_in + HopLatency, report_at + RuleTurn
                          ) : CycleLimit, "one class released");
      for (int c = 0; c < NumClasses; c++) begin
        hold[PortEast][class_vc(c==1, 1)] = 1'b0;
        hold_report[PortEast][c] = 1'b0;
      end
      wait_quiet("one class released");
    end
  endtask

  // Send a head to the router in the cycles around the arrival of the report it waits for
  task automatic test_reuse_report_cycle();
    int dest;
    int first;
    int second;
    longint start;
    longint report_at;
    cld_vc_t vc;
    reuse_route(dest);
    for (int c = 0; c < NumClasses; c++) begin
      vc = class_vc(c == 1, 1);
      for (int offset = -3; offset <= 3; offset++) begin
        $display("[%0d] class %0d: head sent %0d cycles after the report of the packet ahead",
                 cycle, c, offset);
        hold[PortEast][vc] = 1'b1;
        hold_report[PortEast][c] = 1'b1;
        first = send_packet(PortWest, vc, endpoint(dest, PortLocal), 1 + pick(3), cycle + 2);
        wait_tail_out(first);
        start = cycle + 6;
        report_at = start - offset;
        second = send_packet(PortSouth, vc, endpoint(dest, PortLocal), 1, start);
        release_report(PortEast, c, report_at);
        wait_out(second);
        run_cycles(2);
        if (packets[second].head_in != start)
          fail($sformatf("head went in at %0d, not at %0d", packets[second].head_in, start));
        check_reuse_or_fall(second, max_cycle(start + HopLatency, report_at + RuleTurn),
                            "head around a report");
        hold[PortEast][vc] = 1'b0;
        wait_quiet("head around a report");
      end
    end
  endtask

  // Send a head on an adaptive input VC behind a packet that this router has allocated
  // each kind of output, as an upstream router may once the packet is reported
  task automatic test_reuse_kinds();
    cld_table_entry_t entry;
    int in_port;
    int held_port;
    int first;
    int second;
    int filler;
    int ap_port;
    int escape_dest;
    int sink_dest;
    int adaptive_dest;
    int sends_before;
    int kinds;
    cld_endpoint_t first_dst;
    cld_endpoint_t second_dst;
    cld_vc_t vc;
    cld_vc_t held_vc;
    string kind_name;
    reuse_route(adaptive_dest);
    in_port = is_link_port(PortWest) ? PortWest : PortSouth;
    ap_port = -1;
    for (int d = 0; d < NumDirs; d++) if (is_ejection(d)) ap_port = d;

    // Give one destination an empty mask and one an invalid entry
    escape_dest = (int'(node_id) + 17) % int'(MaxNodes);
    sink_dest = (int'(node_id) + 19) % int'(MaxNodes);
    drain = 1'b1;
    entry = '{
        adaptive: 4'b0000,
        rsp_escape: PortEast,
        rsp_valid: 1'b1,
        req_escape: PortEast,
        req_valid: 1'b1
    };
    write_entry(node_id, escape_dest, entry);
    write_entry(node_id, sink_dest, '0);
    cfg_flush();
    drain = 1'b0;
    kinds = (ap_port >= 0) ? 6 : 4;
    for (int c = 0; c < NumClasses; c++) begin
      vc = class_vc(c == 1, 1);
      for (int kind = 0; kind < kinds; kind++) begin
        held_port = PortEast;
        held_vc = vc;
        second_dst = endpoint(node_id, PortLocal);
        case (kind)
          0: begin
            kind_name = "adaptive";
            first_dst = endpoint(adaptive_dest, PortLocal);
          end
          1: begin
            kind_name = "escape";
            first_dst = endpoint(escape_dest, PortLocal);
            held_vc   = class_vc(c == 1, 0);
          end
          2: begin
            kind_name  = "local ejection";
            first_dst  = endpoint(node_id, PortLocal);
            held_port  = PortLocal;
            second_dst = endpoint(adaptive_dest, PortLocal);
          end
          3: begin
            kind_name = "sink";
            first_dst = endpoint(sink_dest, PortLocal);
            held_port = -1;
          end
          4: begin
            kind_name = "access-point ejection";
            first_dst = endpoint(node_id, ap_port);
            held_port = ap_port;
          end
          default: begin
            kind_name = "access-point escape after the patience";
            first_dst = endpoint(node_id, ap_port);
            held_port = ap_port;
            held_vc   = class_vc(c == 1, 0);
          end
        endcase
        $display("[%0d] class %0d: input %0d sends a head behind a packet allocated %s", cycle, c,
                 in_port, kind_name);
        if (held_port >= 0) hold[held_port][held_vc] = 1'b1;

        // Use up the access point's adaptive credits from the local input
        if (kind == 5) begin
          hold[held_port][vc] = 1'b1;
          filler = send_packet(PortLocal, vc, first_dst, VcDepth, cycle + 1);
          wait_sent(filler);
        end
        sends_before = reuse_sends;
        first = send_packet(in_port, vc, first_dst, 5, cycle + 2);
        second = send_packet(in_port, vc, second_dst, 1 + pick(3), cycle + 2);
        run_cycles(40);
        if (kind == 5 && (packets[first].out_vc != held_vc || packets[first].head_out !=
                          packets[first].head_in + HopLatency + patience))
          fail($sformatf(
               "packet %0d for the access point left on VC %0d after %0d cycles, expected escape after %0d",
               first,
               packets[first].out_vc,
               packets[first].head_out - packets[first].head_in,
               HopLatency + patience
               ));
        if (held_port >= 0) hold[held_port][held_vc] = 1'b0;
        if (kind == 5) hold[held_port][vc] = 1'b0;
        wait_quiet("head behind an allocated packet");

        // Check the second head went in behind the first only where the first was reported
        if (kind < 4 && (packets[second].head_in > packets[first].tail_credit_at ||
                         reuse_sends != sends_before + 1))
          fail($sformatf(
               "%s: second head went in at %0d, the first packet's tail left the buffer at %0d",
               kind_name,
               packets[second].head_in,
               packets[first].tail_credit_at
               ));
        if (kind >= 4 && packets[second].head_in <= packets[first].tail_credit_at)
          fail($sformatf(
               "second head went in at %0d before the access-point packet's tail left at %0d",
               packets[second].head_in,
               packets[first].tail_credit_at
               ));
        if (packets[first].report_at < 0 || (kind >= 4 &&
                                             packets[first].report_at != packets[first].tail_credit_at))
          fail($sformatf(
               "%s: first packet reported at %0d, head freed at %0d, tail at %0d",
               kind_name,
               packets[first].report_at,
               packets[first].head_credit_at,
               packets[first].tail_credit_at
               ));
        $display(
            "[%0d] first packet reported at %0d, head freed at %0d, tail at %0d, next head in at %0d",
            cycle, packets[first].report_at, packets[first].head_credit_at,
            packets[first].tail_credit_at, packets[second].head_in);
      end
    end
  endtask

  // Sink heads whose entry is invalid or names a bad port
  task automatic test_unroutable();
    cld_table_entry_t entry;
    cld_table_entry_t good;
    int input_ports[$];
    int dests[$];
    int id;
    int in_port;
    logic [NumPorts-1:0] exits;
    load_tables(0);
    exact_report = 1'b1;
    for (int p = 0; p < NumPorts; p++) if (present[p]) input_ports.push_back(p);
    for (int d = 0; d < int'(MaxNodes); d++) begin
      if (d != int'(node_id) && node_live(CFG, d)) dests.push_back(d);
    end

    // Build one broken entry per case
    drain = 1'b1;
    good  = routable_entry();
    for (int k = 0; k < 8; k++) begin
      entry = good;
      case (k)
        0: entry.req_valid = 1'b0;
        1: entry.rsp_valid = 1'b0;
        2: entry = '0;
        3: begin
          entry.req_escape = PortLocal;
          entry.rsp_escape = PortLocal;
        end
        4: begin
          entry.req_escape = cld_port_t'(5);
          entry.rsp_escape = cld_port_t'(7);
        end
        5: entry.adaptive = entry.adaptive | ~link_mask();
        6: begin
          entry.req_escape = cld_port_t'(PortLocal + 2);
          entry.rsp_escape = cld_port_t'(PortLocal + 3);
        end
        default: begin
          for (int d = 0; d < NumDirs; d++) begin
            if (!is_link_port(d)) begin
              entry.req_escape = cld_port_t'(d);
              entry.rsp_escape = cld_port_t'(d);
            end
          end
        end
      endcase
      write_entry(node_id, dests[k], entry);
    end
    cfg_flush();
    drain = 1'b0;

    // Send each case from every input, alone, then a good packet behind it
    for (int k = 0; k < 8; k++) begin
      foreach (input_ports[i]) begin
        in_port = input_ports[i];
        for (int v = 0; v < NumVcs; v++) begin
          exits = exits_here(endpoint(dests[k], PortLocal), cld_vc_t'(v));
          if (!unroutable_here(endpoint(dests[k], PortLocal), cld_vc_t'(v)) && exits[in_port])
            continue;
          id = send_packet(in_port, cld_vc_t'(v), endpoint(dests[k], PortLocal), 1 + (v % 3) * 2);
          if (packets[id].sink) begin
            void'(send_packet(in_port, cld_vc_t'(v), pick_destination(in_port, cld_vc_t'(v), 1'b0),
                              2));
          end
          wait_quiet("unroutable case");
        end
      end
      $display("[%0d] case %0d done, %0d sunk so far", cycle, k, sunk_count);
    end

    $display("[%0d] destination port that is not an ejection port", cycle);
    foreach (input_ports[i]) begin
      for (int d = 0; d < NumDirs; d++) begin
        if (is_ejection(d) || d == input_ports[i]) continue;
        void'(send_packet(input_ports[i], cld_vc_t'(pick(NumVcs)), endpoint(node_id, d), 2));
        wait_quiet("bad destination port");
      end
    end
    if (sunk_count == 0) fail("no packet was sunk");
  endtask

  // One access to the reduced route unit, answered at the next falling edge
  task automatic reduced_access(bit write, int node, int dest, logic [RegWidth-1:0] wdata,
                                output cld_cfgbus_rsp_t rsp);
    reduced_cfg_req = '0;
    reduced_cfg_req.valid = 1'b1;
    reduced_cfg_req.write = write;
    reduced_cfg_req.node = cld_node_t'(node);
    reduced_cfg_req.offset = CfgOffsetWidth'(dest * 4);
    reduced_cfg_req.wdata = wdata;
    reduced_cfg_req.patience = patience;
    @(negedge clk);
    rsp = reduced_cfg_rsp;
    reduced_cfg_req.valid = 1'b0;
    @(negedge clk);
  endtask

  // Expected route of a head from a table entry, or of the zero entry past the table
  function automatic cld_route_t reduced_expect(cld_table_entry_t entry, int dest, bit response,
                                                bit check_ports);
    cld_route_t route;
    route = '0;
    if (dest >= int'(ReducedNodes)) entry = '0;
    route.unroutable = !entry_valid(entry, response);
    route.adaptive = entry.adaptive;
    route.escape = cld_port_t'(entry_escape(entry, response));
    if (check_ports) begin
      if (!is_link_port(int'(route.escape))) route.unroutable = 1'b1;
      for (int d = 0; d < NumDirs; d++)
      if (entry.adaptive[d] && !is_link_port(d)) route.unroutable = 1'b1;
    end
    return route;
  endfunction

  // Write every destination of a four-entry table and its neighbour copies, then check
  // the answers, the valid flags and the routes of every destination
  task automatic test_reduced_table();
    cld_table_entry_t own[MaxNodes];
    cld_table_entry_t copy[NumDirs][MaxNodes];
    cld_table_entry_t entry;
    cld_cfgbus_rsp_t rsp;
    cld_route_t seen;
    cld_route_t expected;
    cld_flit_t flit;
    int next_node;
    int checked;
    reduced_flit = '0;
    reduced_next_dst = '0;
    reduced_next_port = '0;
    reduced_next_rsp = '0;

    // Write own entries and neighbour copies for all destinations
    $display("[%0d] reduced table of %0d entries: write all %0d destinations", cycle, ReducedNodes,
             MaxNodes);
    for (int dest = 0; dest < int'(MaxNodes); dest++) begin
      own[dest] = routable_entry();
      reduced_access(1'b1, node_id, dest, {20'h0, own[dest]}, rsp);
      if (rsp.ack !== 1'b1 || rsp.err !== 1'b0)
        fail($sformatf("reduced table write of destination %0d not acknowledged", dest));
    end
    for (int d = 0; d < NumDirs; d++) begin
      next_node = neighbour(CFG, int'(node_id), d);
      if (!is_link_port(d) || next_node < 0) continue;
      for (int dest = 0; dest < int'(MaxNodes); dest++) begin
        copy[d][dest] = cld_table_entry_t'(next_random());
        reduced_access(1'b1, next_node, dest, {20'h0, copy[d][dest]}, rsp);
        if (rsp.ack !== 1'b0) fail($sformatf("reduced copy write of node %0d answered", next_node));
      end
    end

    // Read back, zero past the table
    $display("[%0d] read back every destination", cycle);
    for (int dest = 0; dest < int'(MaxNodes); dest++) begin
      entry = dest < int'(ReducedNodes) ? own[dest] : '0;
      reduced_access(1'b0, node_id, dest, '0, rsp);
      if (rsp.ack !== 1'b1 || rsp.rdata !== RegWidth'(entry))
        fail($sformatf(
             "reduced table read of destination %0d: ack %b data %h, expected %h",
             dest,
             rsp.ack,
             rsp.rdata,
             entry
             ));
    end

    // Check the destination valid flags
    for (int dest = 0; dest < int'(MaxNodes); dest++) begin
      entry = dest < int'(ReducedNodes) ? own[dest] : '0;
      if (reduced_dest_valid[dest] !== entry.req_valid)
        fail($sformatf(
             "reduced destination %0d valid flag %b, expected %b",
             dest,
             reduced_dest_valid[dest],
             entry.req_valid
             ));
    end

    // Resolve a local head to every destination in both classes
    $display("[%0d] resolve local heads to every destination", cycle);
    checked = 0;
    for (int dest = 0; dest < int'(MaxNodes); dest++) begin
      if (dest == int'(node_id)) continue;
      for (int response = 0; response < 2; response++) begin
        flit = '0;
        flit.valid = 1'b1;
        flit.head = 1'b1;
        flit.vc = class_vc(response[0], 0);
        flit.payload[EndpointWidth-1:0] = endpoint(dest, PortLocal);
        reduced_flit[PortLocal] = flit;
        #1;
        seen = reduced_route[PortLocal];
        expected = reduced_expect(own[dest], dest, response[0], 1'b1);
        if (seen.unroutable !== expected.unroutable || seen.adaptive !== expected.adaptive ||
            seen.escape !== expected.escape)
          fail($sformatf(
               "reduced route to node %0d class %0d: unroutable %b adaptive %b escape %0d, expected %b %b %0d",
               dest,
               response,
               seen.unroutable,
               seen.adaptive,
               seen.escape,
               expected.unroutable,
               expected.adaptive,
               expected.escape
               ));
        checked++;
        @(negedge clk);
      end
    end
    reduced_flit = '0;

    // Look up every destination in each neighbour copy
    $display("[%0d] look up every destination in the neighbour copies", cycle);
    for (int d = 0; d < NumDirs; d++) begin
      next_node = neighbour(CFG, int'(node_id), d);
      if (!is_link_port(d) || next_node < 0) continue;
      for (int dest = 0; dest < int'(MaxNodes); dest++) begin
        if (dest == next_node) continue;
        for (int response = 0; response < 2; response++) begin
          reduced_next_port[PortLocal] = cld_port_t'(d);
          reduced_next_dst[PortLocal]  = endpoint(dest, PortLocal);
          reduced_next_rsp[PortLocal]  = response[0];
          #1;
          seen = reduced_next_route[PortLocal];
          expected = reduced_expect(copy[d][dest], dest, response[0], 1'b0);
          if (seen.unroutable !== expected.unroutable || seen.adaptive !== expected.adaptive ||
              seen.escape !== expected.escape)
            fail($sformatf(
                 "reduced lookahead via port %0d to node %0d class %0d: unroutable %b adaptive %b escape %0d, expected %b %b %0d",
                 d,
                 dest,
                 response,
                 seen.unroutable,
                 seen.adaptive,
                 seen.escape,
                 expected.unroutable,
                 expected.adaptive,
                 expected.escape
                 ));
          checked++;
          @(negedge clk);
        end
      end
    end
    reduced_next_port = '0;
    reduced_next_dst  = '0;
    reduced_next_rsp  = '0;
    $display("[%0d] %0d reduced routes checked", cycle, checked);
  endtask

  // Drop flits on VC 6 and 7 and report each, one per cycle, behind a sunk head
  task automatic test_bad_vc(int total);
    int port;
    int dest;
    int id;
    int input_ports[$];
    cld_vc_t vc;
    load_tables(0);
    for (int p = 0; p < NumPorts; p++) if (present[p]) input_ports.push_back(p);

    $display(
        "[%0d] random traffic, and in 20%% of cycles a flit on VC 6 or 7 on one input if it is free",
        cycle);
    bad_rate = 200;
    for (int i = 0; i < total; i++) begin
      do port = pick(NumPorts); while (!present[port]);
      vc = cld_vc_t'(pick(NumVcs));
      void'(send_packet(port, vc, pick_destination(port, vc, 1'b0), 1 + pick(5)));
      if (i % 50 == 49) run_cycles(pick(40));
    end
    wait_quiet("traffic with flits on VC 6 and 7");
    bad_rate = 0;
    wait_quiet("the last flits on VC 6 and 7");
    $display("[%0d] %0d such flits sent, %0d reported", cycle, bad_sent, bad_reported);
    if (bad_reported < 100) fail("too few flits on VC 6 and 7 were reported");

    $display("[%0d] such a flit on every present input in one cycle", cycle);
    for (int round = 0; round < 10; round++) begin
      bad_all_at = cycle + 2;
      wait_until(bad_all_at + 1);
      wait_quiet("flits on VC 6 and 7 on every input");
    end
    if (bad_hidden == 0) fail("no cycle had two flits on VC 6 or 7");

    $display("[%0d] such flits in the cycle an unroutable head is sunk", cycle);
    drain = 1'b1;
    dest  = (int'(node_id) + 1) % int'(MaxNodes);
    while (!node_live(CFG, dest) || dest == int'(node_id)) dest = (dest + 1) % int'(MaxNodes);
    write_entry(node_id, dest, '0);
    cfg_flush();
    drain = 1'b0;
    send_rate = 1000;
    exact_report = 1'b1;
    for (int round = 0; round < 10; round++) begin
      port = input_ports[round%input_ports.size()];
      vc   = cld_vc_t'(pick(NumVcs));
      id   = send_packet(port, vc, endpoint(dest, PortLocal), 1, cycle + 2);
      if (!packets[id].sink) fail("the cleared entry should sink the packet");
      bad_all_at = cycle + 2;
      wait_until(bad_all_at + 1);
      wait_quiet("flits on VC 6 and 7 beside an unroutable head");
      if (packets[id].head_in != bad_all_at)
        fail($sformatf(
             "unroutable head went in at %0d, not with the flits at %0d",
             packets[id].head_in,
             bad_all_at
             ));
    end
    exact_report = 1'b0;
    $display("[%0d] %0d flits on VC 6 and 7 sent, %0d reported, %0d left unreported as specified",
             cycle, bad_sent, bad_reported, bad_hidden);
  endtask

  // Reset in mid-traffic, then use the router in the first cycle after it
  task automatic test_reset();
    int id;
    random_reports();
    for (int round = 0; round < 2; round++) begin
      load_tables(0);
      $display("[%0d] round %0d: traffic, then reset in the middle of it", cycle, round);
      for (int i = 0; i < 300; i++) begin
        int port;
        cld_vc_t vc;
        do port = pick(NumPorts); while (!present[port]);
        vc = cld_vc_t'(pick(NumVcs));
        void'(send_packet(port, vc, pick_destination(port, vc, 1'b0), 1 + pick(5)));
      end
      run_cycles(100 + pick(100));
      apply_reset(3 + pick(3));

      // Queue an access and a packet for the first cycle out of reset
      cfg_access(1'b0, node_id, 4 * ((int'(node_id) + 1) % int'(MaxNodes)), 0);
      id = send_packet(
          PortLocal,
          cld_vc_t'(pick(
              NumVcs
          )),
          endpoint(
              (int'(node_id) + 1) % int'(MaxNodes), PortLocal
          ),
          3
      );
      if (!packets[id].sink) fail("a reset table should make every destination unroutable");
      exact_report = 1'b1;
      release_reset();
      $display("[%0d] reset released, read a table entry and send a packet at once", cycle);
      wait_quiet("first packet after reset");
      if (!packets[id].reported) fail("packet to a reset table was not reported");
      exact_report = 1'b0;
    end
    load_tables(0);
    $display("[%0d] traffic after the reset", cycle);
    for (int i = 0; i < 500; i++) begin
      int port;
      cld_vc_t vc;
      do port = pick(NumPorts); while (!present[port]);
      vc = cld_vc_t'(pick(NumVcs));
      void'(send_packet(port, vc, pick_destination(port, vc, 1'b0), 1 + pick(5)));
    end
    wait_quiet("traffic after reset");
  endtask

  // Directed test helpers

  task automatic wait_until(longint at);
    while (cycle < at) @(negedge clk);
  endtask

  task automatic wait_sent(int id);
    longint start;
    start = cycle;
    while (packets[id].tail_in < 0) begin
      @(negedge clk);
      if (cycle - start > 2000) begin
        $display("FAIL %s: packet %0d was never sent", test_name, id);
        $fatal(1);
      end
    end
  endtask

  task automatic hold_port(int port, bit value);
    for (int v = 0; v < NumVcs; v++) begin
      hold[port][v] = value;
      allowance[port][v] = 0;
      freed[port][v].delete();
    end
  endtask

  // Free one held credit of an output VC and wait until it is driven
  task automatic free_credit(int port, cld_vc_t vc);
    longint start;
    allowance[port][vc] = 1;
    start = cycle;
    while (allowance[port][vc] > 0) begin
      @(negedge clk);
      if (cycle - start > 100) begin
        $display("FAIL %s: output %0d VC %0d has no credit to free", test_name, port, vc);
        $fatal(1);
      end
    end
  endtask

  // Present port other than the given ones, counted from an offset
  function automatic int other_port(int avoid, int avoid2, int offset);
    int ports[$];
    for (int p = 0; p < NumPorts; p++)
    if (present[p] && p != avoid && p != avoid2) ports.push_back(p);
    return ports[offset%ports.size()];
  endfunction

  function automatic int present_count();
    int count;
    count = 0;
    for (int p = 0; p < NumPorts; p++) count += present[p];
    return count;
  endfunction

  // Write one destination per output port whose escape and adaptive port is that output
  task automatic plan_routes(output cld_endpoint_t via[NumPorts]);
    cld_table_entry_t entry;
    int dest;
    dest  = 0;
    drain = 1'b1;
    for (int q = 0; q < NumPorts; q++) begin
      via[q] = endpoint(node_id, PortLocal);
      if (!present[q]) continue;
      if (is_ejection(q)) begin
        via[q] = endpoint(node_id, q);
        continue;
      end
      while (dest == int'(node_id) || !node_live(CFG, dest)) dest++;
      entry = '0;
      entry.req_valid = 1'b1;
      entry.rsp_valid = 1'b1;
      entry.req_escape = cld_port_t'(q);
      entry.rsp_escape = cld_port_t'(q);
      entry.adaptive = NumDirs'(1) << q;
      write_entry(node_id, dest, entry);
      via[q] = endpoint(dest, PortLocal);
      dest++;
    end
    cfg_flush();
    drain = 1'b0;
  endtask

  function automatic bit keeps_vc(cld_vc_t vc);
    return vc_kind(vc) != 1;
  endfunction

  // Single flits into empty VCs that can leave at once, with the output VC free or blocked
  task automatic test_bypass();
    cld_endpoint_t via[NumPorts];
    int out_port;
    int other;
    int id;
    int holder;
    int cases;
    cld_vc_t wait_vc;
    longint start;
    longint expected;
    load_tables(0);
    plan_routes(via);
    extra_delay_percent = 0;
    send_rate = 1000;
    cases = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (!present[p]) continue;
      for (int v = 0; v < NumVcs; v++) begin
        out_port = other_port(p, p, v);
        other = other_port(p, out_port, v);
        $display("[%0d] input %0d VC %0d to output %0d: free, credit-blocked and VC-held cases",
                 cycle, p, v, out_port);

        // Leave through the bypass with the output VC free
        exact_flit_latency = 1'b1;
        void'(send_packet(p, cld_vc_t'(v), via[out_port], 1 + 3 * (v % 2), cycle + 2));
        wait_quiet("bypass with a free output VC");
        exact_flit_latency = 1'b0;
        cases++;

        // Arrive with no output credit and get one a few cycles before or after
        for (int offset = -2; offset <= 3; offset++) begin
          hold_port(out_port, 1'b1);
          for (int k = 0; k < 3; k++) begin
            holder =
                send_packet(other, class_vc(rsp_class(cld_vc_t'(v)), k), via[out_port], VcDepth);
          end
          wait_sent(holder);
          run_cycles(8);
          wait_vc = keeps_vc(cld_vc_t'(v)) ? cld_vc_t'(v) : class_vc(rsp_class(cld_vc_t'(v)), 0);
          start = cycle + 6;
          id = send_packet(p, cld_vc_t'(v), via[out_port], 1, start);
          wait_until(start + offset - 1);
          free_credit(out_port, wait_vc);
          run_cycles(12 + int'(patience));
          expected = max_cycle(packets[id].head_in + HopLatency,
                               released_at[out_port][wait_vc] + CreditTurn);

          // An adaptive head waits out its patience before escape
          if (!keeps_vc(cld_vc_t'(v)))
            expected = max_cycle(expected, packets[id].head_in + HopLatency + patience);
          if (packets[id].head_out != expected)
            fail($sformatf(
                 "input %0d VC %0d flit sent at %0d, credit freed at %0d, left at %0d, expected %0d",
                 p,
                 v,
                 packets[id].head_in,
                 released_at[out_port][wait_vc],
                 packets[id].head_out,
                 expected
                 ));
          hold_port(out_port, 1'b0);
          wait_quiet("credit-blocked bypass");
          cases++;
        end

        // Arrive while another input holds the output VC
        if (!keeps_vc(cld_vc_t'(v))) continue;
        for (int offset = -5; offset <= 3; offset++) begin
          holder = send_packet(other, cld_vc_t'(v), via[out_port], 6, cycle + 2);
          packets[holder].gap = 2;
          id = send_packet(p, cld_vc_t'(v), via[out_port], 1, cycle + 12 + offset);
          wait_quiet("bypass behind a held output VC");
          expected = max_cycle(packets[id].head_in + HopLatency, packets[holder].tail_out + 1);
          if (packets[id].head_in >= packets[holder].tail_out &&
              packets[id].head_out != packets[id].head_in + HopLatency)
            fail($sformatf(
                 "flit sent at %0d after the holder's tail left at %0d took %0d cycles",
                 packets[id].head_in,
                 packets[holder].tail_out,
                 packets[id].head_out - packets[id].head_in
                 ));
          if (packets[id].head_out > max_cycle(
                  packets[id].head_in, packets[holder].tail_out
              ) + HopLatency)
            fail($sformatf(
                 "flit sent at %0d behind a tail that left at %0d waited until %0d",
                 packets[id].head_in,
                 packets[holder].tail_out,
                 packets[id].head_out
                 ));
          cases++;
        end
      end
    end
    $display("[%0d] %0d bypass cases checked", cycle, cases);
  endtask

  // Stream on one VC while every downstream credit comes back alone, so the count toggles
  task automatic test_credit_toggle(int flits);
    cld_endpoint_t via[NumPorts];
    int in_port;
    int out_port;
    int sent;
    int id;
    int wait_cycles[NumVcs];
    int other;
    int filler;
    longint start;
    longint free_at;
    load_tables(0);
    plan_routes(via);
    extra_delay_percent = 0;
    send_rate = 1000;
    for (int v = 0; v < NumVcs; v++) begin
      in_port  = other_port(-1, -1, v);
      out_port = other_port(in_port, in_port, v + 1);
      $display("[%0d] VC %0d from input %0d to output %0d, credits freed one at a time", cycle, v,
               in_port, out_port);
      hold_port(out_port, 1'b1);
      for (int w = 0; w < NumVcs; w++) begin
        turn_check[out_port][w] = keeps_vc(cld_vc_t'(v));
        released_at[out_port][w] = -1;
        wait_cycles[w] = -1;
      end
      sent = 0;
      while (sent < flits) begin
        id = send_packet(in_port, cld_vc_t'(v), via[out_port], 1 + pick(5));
        sent += packets[id].length;
      end

      // Free one credit whenever the router has none left on a VC
      start = cycle;
      while (packets[id].tail_out < 0) begin
        @(negedge clk);
        for (int w = 0; w < NumVcs; w++) begin
          if (outstanding[out_port][w] < VcDepth || allowance[out_port][w] > 0) begin
            wait_cycles[w] = -1;
          end else if (wait_cycles[w] < 0) begin
            wait_cycles[w] = pick(4);
          end else if (wait_cycles[w] == 0) begin
            allowance[out_port][w] = 1;
            wait_cycles[w] = -1;
          end else begin
            wait_cycles[w]--;
          end
        end
        if (cycle - start > 40 * flits) begin
          dump_state();
          $display("FAIL %s: toggled stream stopped", test_name);
          $fatal(1);
        end
      end
      for (int w = 0; w < NumVcs; w++) turn_check[out_port][w] = 1'b0;
      hold_port(out_port, 1'b0);
      wait_quiet("toggled stream");
      $display("[%0d] %0d flits delivered, %0d timed against their freed credit", cycle, sent,
               turn_checked);

      // Burst four flits into an empty VC while single credits come back among them
      if (!keeps_vc(cld_vc_t'(v))) continue;
      other = other_port(in_port, out_port, v);
      $display("[%0d] VC %0d: bursts from input %0d into output %0d with no credit left", cycle, v,
               in_port, out_port);
      for (int offset = -2; offset <= 5; offset++) begin
        for (int pattern = 0; pattern < 3; pattern++) begin
          hold_port(out_port, 1'b1);
          filler = send_packet(other, cld_vc_t'(v), via[out_port], VcDepth);
          wait_sent(filler);
          run_cycles(8);
          hold_port(out_port, 1'b1);
          turn_check[out_port][v] = 1'b1;
          start = cycle + 4;
          id = send_packet(in_port, cld_vc_t'(v), via[out_port], VcDepth, start);
          free_at = start + offset;
          for (int k = 0; k < VcDepth; k++) begin
            wait_until(free_at - 1);
            allowance[out_port][v] = 1;
            free_at += (pattern == 0) ? 1 : (pattern == 1) ? 2 + k % 2 : 1 + pick(4);
          end
          run_cycles(12);
          if (!packets[id].done || freed[out_port][v].size() != 0)
            fail($sformatf(
                 "burst on VC %0d with credits freed from offset %0d: packet %s, %0d credits unused",
                 v,
                 offset,
                 packets[id].done ? "done" : "not done",
                 freed[out_port][v].size()
                 ));
          turn_check[out_port][v] = 1'b0;
          hold_port(out_port, 1'b0);
          wait_quiet("burst on a toggling credit");
        end
      end
      $display("[%0d] %0d flits timed against their freed credit", cycle, turn_checked);
    end
    if (turn_checked == 0) fail("no flit was timed against a freed credit");
  endtask

  // Fill one input VC to four flits, then drain it one credit at a time. The upstream
  // sends heads as an interface does, because a router would keep a second adaptive
  // head back until the one ahead of it is allocated.
  task automatic test_vc_fill();
    cld_endpoint_t via[NumPorts];
    int out_port;
    int id;
    int sent;
    longint out_before;
    longint total_before;
    int steps;
    load_tables(0);
    plan_routes(via);
    extra_delay_percent = 0;
    send_rate = 1000;
    free_upstream = 1'b1;
    steps = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (!present[p]) continue;
      for (int v = 0; v < NumVcs; v++) begin
        out_port = other_port(p, p, v + p);
        hold_port(out_port, 1'b1);
        for (int w = 0; w < NumVcs; w++) released_at[out_port][w] = -1;
        out_before = vc_flits[out_port][v];
        sent = 0;
        while (sent < 3 * VcDepth + 12) begin
          id = send_packet(p, cld_vc_t'(v), via[out_port], 1 + pick(5));
          sent += packets[id].length;
        end
        run_cycles(40);

        // Check the buffer holds exactly four flits and no credit went back early
        if (in_fifo[p][v].size() != VcDepth || send_credit[p][v] != 0)
          fail($sformatf(
               "input %0d VC %0d holds %0d flits with %0d credits upstream, expected %0d and 0",
               p,
               v,
               in_fifo[p][v].size(),
               send_credit[p][v],
               VcDepth
               ));
        if (keeps_vc(
                cld_vc_t'(v)
            ) && (vc_flits[out_port][v] != out_before + VcDepth ||
                  outstanding[out_port][v] != VcDepth))
          fail($sformatf(
               "output %0d VC %0d sent %0d flits on four credits",
               out_port,
               v,
               vc_flits[out_port][v] - out_before
               ));
        $display("[%0d] input %0d VC %0d full behind output %0d, drain one flit per credit", cycle,
                 p, v, out_port);

        // Drain one flit per freed credit, at random spacing
        if (keeps_vc(cld_vc_t'(v))) begin
          turn_check[out_port][v] = 1'b1;
          for (int step = 0; step < 12; step++) begin
            out_before   = vc_flits[out_port][v];
            total_before = port_flits[out_port];
            free_credit(out_port, cld_vc_t'(v));
            run_cycles(CreditTurn + 1);
            if (vc_flits[out_port][v] != out_before + 1 || port_flits[out_port] != total_before + 1)
              fail($sformatf(
                   "one freed credit on output %0d VC %0d let %0d flits out",
                   out_port,
                   v,
                   port_flits[out_port] - total_before
                   ));
            run_cycles(pick(4));
            if (in_fifo[p][v].size() != VcDepth || send_credit[p][v] != 0)
              fail($sformatf(
                   "input %0d VC %0d not refilled to %0d flits after step %0d (%0d held, %0d credits)",
                   p,
                   v,
                   VcDepth,
                   step,
                   in_fifo[p][v].size(),
                   send_credit[p][v]
                   ));
            steps++;
          end
          turn_check[out_port][v] = 1'b0;
        end
        hold_port(out_port, 1'b0);
        wait_quiet("VC drain");
      end
    end
    $display("[%0d] %0d single-credit drain steps checked", cycle, steps);
  endtask

  // Start packets on every VC of every port in the same cycle
  task automatic test_all_vcs(int rounds);
    longint start;
    bit held;
    load_tables(0);
    extra_delay_percent = 0;
    send_rate = 1000;
    for (int round = 0; round < rounds; round++) begin
      held  = round % 2 == 1;
      start = cycle + 2;
      if (held) for (int p = 0; p < NumPorts; p++) hold_port(p, 1'b1);
      for (int p = 0; p < NumPorts; p++) begin
        if (!present[p]) continue;
        for (int v = 0; v < NumVcs; v++) begin
          void'(send_packet(p, cld_vc_t'(v), pick_destination(p, cld_vc_t'(v), 1'b0), 1 + pick(4),
                            start));
        end
      end
      if (held) begin
        run_cycles(30);
        for (int p = 0; p < NumPorts; p++) hold_port(p, 1'b0);
      end
      wait_quiet("all VCs at once");
      if (round % 10 == 0)
        $display("[%0d] round %0d: %0d packets delivered", cycle, round, done_count);
      if (round % 10 == 1)
        $display(
            "[%0d] round %0d: outputs held then freed together, %0d packets delivered",
            cycle,
            round,
            done_count
        );
    end
  endtask

  // Let body flits arrive while their head waits for its output VC or for the switch
  task automatic test_body_wait();
    cld_endpoint_t via[NumPorts];
    int in_port;
    int other;
    int out_port;
    int holder;
    int id;
    int cases;
    cld_vc_t vcs[4] = '{VcReqEscape, VcReqExpress, VcRspEscape, VcRspExpress};
    load_tables(0);
    plan_routes(via);
    extra_delay_percent = 0;
    send_rate = 1000;
    cases = 0;
    foreach (vcs[i]) begin
      in_port = other_port(-1, -1, i);
      other = other_port(in_port, in_port, i);
      out_port = other_port(in_port, other, i);
      $display("[%0d] VC %0d: head from input %0d waits for output %0d held by input %0d", cycle,
               vcs[i], in_port, out_port, other);
      for (int offset = -8; offset <= 2; offset++) begin
        for (int body_delay = 1; body_delay <= 3; body_delay++) begin
          holder = send_packet(other, vcs[i], via[out_port], 6, cycle + 2);
          packets[holder].gap = 2;
          id = send_packet(in_port, vcs[i], via[out_port], 5, cycle + 12 + offset);
          packets[id].body_at = packets[id].ready_at + body_delay;
          wait_quiet("body behind a waiting head");
          if (packets[id].head_out > max_cycle(
                  packets[id].head_in, packets[holder].tail_out
              ) + HopLatency)
            fail($sformatf(
                 "head sent at %0d behind a tail that left at %0d waited until %0d",
                 packets[id].head_in,
                 packets[holder].tail_out,
                 packets[id].head_out
                 ));
          cases++;
        end
      end
    end

    // Make a best-effort head wait for the switch behind an express stream
    for (int c = 0; c < 2; c++) begin
      in_port = other_port(-1, -1, c);
      other = other_port(in_port, in_port, c);
      out_port = other_port(in_port, other, c);
      $display("[%0d] class %0d: best-effort packet from input %0d against express from input %0d",
               cycle, c, in_port, other);
      for (int offset = 0; offset < 8; offset++) begin
        for (int k = 0; k < 12; k++)
        void'(send_packet(other, class_vc(c == 1, 2), via[out_port], 1 + k % 2, cycle + 2));
        id = send_packet(in_port, class_vc(c == 1, 0), via[out_port], 5, cycle + 4 + offset);
        packets[id].body_at = packets[id].ready_at + 1 + offset % 3;
        wait_quiet("best-effort behind express");
        cases++;
      end
    end
    $display("[%0d] %0d waiting-head cases checked", cycle, cases);
  endtask

  // Send a head on a VC in the cycle that VC's previous tail leaves the buffer
  task automatic test_head_after_tail();
    cld_endpoint_t via[NumPorts];
    int in_port;
    int other;
    int first_out;
    int second_out;
    int first;
    int second;
    int cases;
    cld_vc_t wait_vc;
    longint start;
    longint expected;
    load_tables(0);
    plan_routes(via);
    extra_delay_percent = 0;
    send_rate = 1000;
    cases = 0;
    for (int v = 0; v < NumVcs; v++) begin
      in_port = other_port(-1, -1, v);
      other = other_port(in_port, in_port, v);
      first_out = other_port(in_port, other, v);
      second_out = other_port(in_port, first_out, v + 1);
      wait_vc = keeps_vc(cld_vc_t'(v)) ? cld_vc_t'(v) : class_vc(rsp_class(cld_vc_t'(v)), 0);
      $display("[%0d] VC %0d on input %0d: tail blocked at output %0d, next head to output %0d",
               cycle, v, in_port, first_out, second_out);
      for (int offset = -3; offset <= 5; offset++) begin

        // Use up the credits of the first output, then park a packet in front
        hold_port(first_out, 1'b1);
        for (int k = 0; k < 3; k++)
        first = send_packet(other, class_vc(rsp_class(cld_vc_t'(v)), k), via[first_out], VcDepth);
        wait_sent(first);
        run_cycles(8);
        first = send_packet(in_port, cld_vc_t'(v), via[first_out], 2);
        wait_sent(first);
        run_cycles(6);

        // Free its credits and send the next head at an offset from the release
        start  = cycle + 6;
        second = send_packet(in_port, cld_vc_t'(v), via[second_out], 2, start + offset);
        wait_until(start - 1);
        allowance[first_out][wait_vc] = 2;
        run_cycles(20);
        expected = max_cycle(packets[second].head_in + HopLatency, packets[first].tail_out + 1);
        if (!packets[first].done || packets[second].head_out != expected)
          fail($sformatf(
               "VC %0d head sent at %0d left at %0d, tail before it left at %0d, expected %0d",
               v,
               packets[second].head_in,
               packets[second].head_out,
               packets[first].tail_out,
               expected
               ));
        hold_port(first_out, 1'b0);
        wait_quiet("head after tail");
        cases++;
      end
    end
    $display("[%0d] %0d head-after-tail cases checked", cycle, cases);
  endtask

  // Saturate every output with best-effort packets and time express flits through them
  task automatic test_express_load(int rounds);
    int first_port;
    int second_port;
    cld_endpoint_t first_dst;
    cld_endpoint_t second_dst;
    logic [NumPorts-1:0] first_exit;
    longint start;
    int starved;
    int port;
    longint flits_before[NumPorts];
    longint busy;
    cld_vc_t vc;
    load_tables(0);
    extra_delay_percent = 0;
    send_rate = 1000;
    exact_latency[VcReqExpress] = 1'b1;
    exact_latency[VcRspExpress] = 1'b1;
    starved = 0;
    for (int i = 0; i < 60 * present_count(); i++) begin
      do port = pick(NumPorts); while (!present[port]);
      vc = cld_vc_t'(pick(2) + 3 * pick(2));
      void'(send_packet(port, vc, pick_destination(port, vc, 1'b0), 1 + pick(5)));
    end
    run_cycles(60);
    start = cycle + 2;
    for (int p = 0; p < NumPorts; p++) flits_before[p] = port_flits[p];
    timed_heads = 0;
    $display("[%0d] %0d rounds of two express flits under best-effort load", cycle, rounds);
    for (int round = 0; round < rounds; round++) begin
      first_port = other_port(-1, -1, pick(NumPorts));
      second_port = other_port(first_port, first_port, pick(NumPorts));
      vc = cld_vc_t'(2 + 3 * pick(2));
      first_dst = pick_destination(first_port, vc, 1'b0);
      first_exit = exits_here(first_dst, vc);
      second_dst = pick_destination(second_port, vc ^ 3'd7, 1'b0);
      for (
          int attempt = 0;
          attempt < 20 && (exits_here(second_dst, vc ^ 3'd7) & first_exit) != 0;
          attempt++
      )
      second_dst = pick_destination(second_port, vc ^ 3'd7, 1'b0);
      void'(send_packet(first_port, vc, first_dst, 1, start + 4 * round));
      if ((exits_here(second_dst, vc ^ 3'd7) & first_exit) == 0)
        void'(send_packet(second_port, vc ^ 3'd7, second_dst, 1, start + 4 * round));

      // Keep the best-effort queues full
      if (round % 4 == 0) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (!present[p] || pending[p].size() > 30) continue;
          for (int k = 0; k < 8; k++) begin
            vc = cld_vc_t'(pick(2) + 3 * pick(2));
            void'(send_packet(p, vc, pick_destination(p, vc, 1'b0), 1 + pick(5)));
          end
        end
      end
      wait_until(start + 4 * round);
      for (int p = 0; p < NumPorts; p++) if (present[p] && pending[p].size() == 0) starved++;
      if (round % 100 == 99)
        $display("[%0d] %0d rounds, %0d packets delivered", cycle, round + 1, done_count);
    end
    busy = 0;
    for (int p = 0; p < NumPorts; p++) busy += port_flits[p] - flits_before[p];
    busy = busy * 1000 / ((cycle - start) * present_count());
    wait_quiet("express under full load");
    $display("[%0d] %0d express heads timed at %0d cycles, output links busy %0d per 1000 cycles",
             cycle, timed_heads, HopLatency, busy);
    if (starved > 0) fail($sformatf("best-effort queues ran dry %0d times", starved));
  endtask

  // Every flit of short packets at zero load, back to back or spaced out
  task automatic test_zero_load_flits();
    cld_endpoint_t dst;
    int id;
    int count;
    load_tables(0);
    extra_delay_percent = 0;
    send_rate = 1000;
    exact_flit_latency = 1'b1;
    for (int v = 0; v < NumVcs; v++) exact_latency[v] = 1'b1;
    count = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (!present[p]) continue;
      $display("[%0d] packets of 1 to %0d flits from input %0d, every flit timed", cycle, VcDepth,
               p);
      for (int v = 0; v < NumVcs; v++) begin
        for (int i = 0; i < 6; i++) begin
          dst = pick_destination(p, cld_vc_t'(v), 1'b0);
          id = send_packet(p, cld_vc_t'(v), dst, 1 + (i + v) % VcDepth, cycle + 2);
          packets[id].gap = (i % 3 == 2) ? 8 : 1 + i % 3;
          wait_quiet("zero-load flits");
          count++;
        end
      end
    end
    exact_flit_latency = 1'b0;
    $display("[%0d] %0d packets checked at %0d cycles per flit", cycle, count, HopLatency);
  endtask

  // Reset with buffers full and flits in flight, then send in the first cycle after it
  task automatic test_reset_traffic(int rounds);
    int port;
    int id;
    int first_port;
    int sinks;
    cld_vc_t vc;
    cld_endpoint_t dst;
    random_reports();
    for (int round = 0; round < rounds; round++) begin
      load_tables(0);
      extra_delay_percent = 0;
      send_rate = 1000;
      $display("[%0d] round %0d: traffic%s, then reset", cycle, round,
               round % 2 == 1 ? " with outputs held" : "");
      for (int i = 0; i < 200; i++) begin
        do port = pick(NumPorts); while (!present[port]);
        vc = cld_vc_t'(pick(NumVcs));
        void'(send_packet(port, vc, pick_destination(port, vc, 1'b0), 1 + pick(5)));
      end
      if (round % 2 == 1) for (int p = 0; p < NumPorts; p++) hold_port(p, chance(60));
      run_cycles(40 + pick(80));
      apply_reset(2 + pick(3));
      for (int p = 0; p < NumPorts; p++) hold_port(p, 1'b0);

      // Queue flits for the first cycle after reset, addressed to this node
      first_port = -1;
      sinks = 0;
      for (int p = 0; p < NumPorts; p++) begin
        if (!present[p]) continue;
        if (p == PortLocal) begin
          dst = endpoint((int'(node_id) + 1) % int'(MaxNodes), PortLocal);
          for (int d = 0; d < NumDirs; d++) if (is_ejection(d)) dst = endpoint(node_id, d);
        end else begin
          dst = endpoint(node_id, PortLocal);
        end
        if (first_port >= 0 && round % 3 == 0) continue;
        if (first_port < 0 && p != PortLocal) first_port = p;
        for (int v = 0; v < NumVcs; v++) begin
          id = send_packet(p, cld_vc_t'((v + round) % NumVcs), dst, VcDepth, cycle);
          sinks += packets[id].sink;
        end
      end
      exact_flit_latency = round % 3 == 0;
      exact_report = 1'b1;
      release_reset();
      $display("[%0d] reset released, %s flits to this node at once", cycle,
               round % 3 == 0 ? "one port sends" : "every port sends");
      wait_quiet("first flits after reset");
      exact_flit_latency = 1'b0;
      exact_report = 1'b0;
      $display("[%0d] %0d delivered and %0d sunk after the reset", cycle, done_count, sunk_count);
    end
    load_tables(0);
    $display("[%0d] random traffic after the resets", cycle);
    for (int i = 0; i < 400; i++) begin
      do port = pick(NumPorts); while (!present[port]);
      vc = cld_vc_t'(pick(NumVcs));
      void'(send_packet(port, vc, pick_destination(port, vc, 1'b0), 1 + pick(5)));
    end
    wait_quiet("traffic after reset");
  endtask


  // Main sequence

  initial begin
    int node;
    int seed;
    int count;
    int value;
    int min_rate;
    int max_rate;
    int vc;
    int phases;
    string plan;

    errors = 0;
    cycle = 0;
    last_progress = 0;
    packet_count = 0;
    done_count = 0;
    sunk_count = 0;
    last_own_write = -10;
    check_zero_load_port = 1'b0;
    exact_report = 1'b0;
    exact_flit_latency = 1'b0;
    turn_checked = 0;
    timed_heads = 0;
    bad_rate = 0;
    bad_all_at = -1;
    bad_sent = 0;
    bad_reported = 0;
    bad_hidden = 0;
    credit_delay = CreditDelay;
    due_lateness = -1;
    reset_released_at = 0;
    reuse_grants = 0;
    next_report_late = -1;
    late_reports = 0;
    reuse_sends = 0;
    reports_checked = 0;
    for (int v = 0; v < NumVcs; v++) exact_latency[v] = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumClasses; c++) hold_report[p][c] = 1'b0;
      port_flits[p] = 0;
      for (int v = 0; v < NumVcs; v++) begin
        hold[p][v] = 1'b0;
        turn_check[p][v] = 1'b0;
        vc_flits[p][v] = 0;
      end
    end
    reduced_cfg_req = '0;
    reduced_flit = '0;
    reduced_next_dst = '0;
    reduced_next_port = '0;
    reduced_next_rsp = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "zero_load";
    trace = $test$plusargs("trace");
    noise = $test$plusargs("noise");
    free_upstream = $test$plusargs("free_upstream");
    if (!$value$plusargs("report_delay=%d", report_delay_max)) report_delay_max = 0;
    if (!$value$plusargs("report_percent=%d", report_late_percent)) report_late_percent = 0;
    if (!$value$plusargs("report_tail=%d", report_tail_percent)) report_tail_percent = 0;
    report_noise = $test$plusargs("report_noise");
    if (!$value$plusargs("report_throttle=%d", report_throttle)) report_throttle = 0;
    if (!$value$plusargs("vcs=%b", vc_mask)) vc_mask = '1;
    if (!$value$plusargs("ports=%b", port_mask)) port_mask = '1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("node=%d", node)) node = 45;
    if (!$value$plusargs("rate=%d", send_rate)) send_rate = 700;
    if (!$value$plusargs("delay=%d", extra_delay_max)) extra_delay_max = 12;
    if (!$value$plusargs("delay_percent=%d", extra_delay_percent)) extra_delay_percent = 30;
    if (!$value$plusargs("patience=%d", value)) value = PatienceReset;
    if (!$value$plusargs("throttle=%d", throttle)) throttle = 0;
    rng = 32'h1234_5678 ^ (seed * 32'h0101_0f0f);
    if (rng == 0) rng = 1;
    patience = PatienceWidth'(value);
    drain = 1'b1;
    $display("[0] test %s, seed %0d", test_name, seed);

    // Reset with the clock running
    set_node(node);
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    reset_started_at = 0;
    run_cycles(5);
    clear_links();
    release_reset();
    run_cycles(4);

    case (test_name)
      "readback": test_readback();
      "zero_load": test_zero_load();
      "random": begin
        if (!$value$plusargs("packets=%d", count)) count = 3000;
        if (!$value$plusargs("broken=%d", value)) value = 0;
        if (!$value$plusargs("phases=%d", phases)) phases = 1;
        test_random(count, value, phases);
      end
      "stream": begin
        if (!$value$plusargs("vc=%d", vc)) vc = 0;
        if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 790;
        if (!$value$plusargs("max_rate=%d", max_rate)) max_rate = 1000;
        if (!$value$plusargs("length=%d", count)) count = 5;
        test_stream(cld_vc_t'(vc), count, min_rate, max_rate);
      end
      "express_priority": test_express_priority(200);
      "express_contention": test_express_contention(20);
      "express_saturate": begin
        if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 1000;
        if (!$value$plusargs("max_rate=%d", max_rate)) max_rate = 1000;
        if (!$value$plusargs("plan=%s", plan)) plan = "alternating";
        if (!$value$plusargs("lateness=%d", value)) value = 2;
        test_express_saturate(plan, min_rate, max_rate, value);
      end
      "tail_then_head": test_tail_then_head();
      "express_rate": begin
        if (!$value$plusargs("packets=%d", count)) count = 40;
        if (!$value$plusargs("lateness=%d", value)) value = 120;
        if (!$value$plusargs("background=%d", phases)) phases = 0;
        test_express_rate(count, value, phases, $test$plusargs("both_classes"));
      end
      "patience_eject": test_patience_eject(value);
      "adaptive_reuse": test_adaptive_reuse();
      "patience_held": test_patience_held();
      "reuse_window": test_reuse_window();
      "reuse_outstanding": test_reuse_outstanding();
      "reuse_report_cycle": test_reuse_report_cycle();
      "reuse_kinds": test_reuse_kinds();
      "reuse_class_apart": test_reuse_class_apart();
      "unroutable": test_unroutable();
      "reduced_table": test_reduced_table();
      "bad_vc": begin
        if (!$value$plusargs("packets=%d", count)) count = 1500;
        test_bad_vc(count);
      end
      "reset": test_reset();
      "bypass": test_bypass();
      "credit_toggle": begin
        if (!$value$plusargs("flits=%d", count)) count = 120;
        test_credit_toggle(count);
      end
      "vc_fill": test_vc_fill();
      "all_vcs": begin
        if (!$value$plusargs("rounds=%d", count)) count = 60;
        test_all_vcs(count);
      end
      "body_wait": test_body_wait();
      "head_after_tail": test_head_after_tail();
      "express_load": begin
        if (!$value$plusargs("rounds=%d", count)) count = 500;
        test_express_load(count);
      end
      "zero_load_flits": test_zero_load_flits();
      "reset_traffic": begin
        if (!$value$plusargs("rounds=%d", count)) count = 6;
        test_reset_traffic(count);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    // Check nothing is left behind
    if (!all_quiet()) fail("packets or credits left over at the end");
    foreach (packets[i]) begin
      if (i >= first_live_id && i < packet_count) begin
        if (packets[i].sink && !packets[i].reported)
          fail($sformatf("unroutable packet %0d was never reported", i));
        if (!packets[i].sink && !packets[i].done)
          fail($sformatf("packet %0d was not delivered", i));
      end
    end
    if (idle !== 1'b1) fail("idle_o low at the end");
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (report_expect[p][c].size() > 0)
          fail($sformatf(
               "input %0d left %0d class %0d adaptive heads unreported, the first packet %0d",
               p,
               report_expect[p][c].size(),
               c,
               report_expect[p][c][0]
               ));
      end
    end
    $display(
        "[%0d] %0d reports checked, %0d adaptive grants by report, %0d reports sent late, %0d heads sent behind a reported head",
        cycle, reports_checked, reuse_grants, late_reports, reuse_sends);
    foreach (repeats[kind]) begin
      if (repeats[kind] > 0)
        $display("[%0d] %0d more failures of kind '%s'", cycle, repeats[kind], kind);
    end
    $display("[%0d] %0d packets delivered, %0d sunk, %0d errors", cycle, done_count, sunk_count,
             errors);
    if (errors == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
