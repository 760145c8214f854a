// Mesh link monitor

module cld_mesh_monitor
  import cld_pkg::*;
  import cld_mesh_tb_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    localparam int Nodes = num_nodes(CFG)
) (
    input logic clk_i,
    input logic enable_i,
    input longint cycle_i,
    input int patience_i,
    input cld_flit_t [Nodes-1:0][NumPorts-1:0] in_flit_i,
    input cld_flit_t [Nodes-1:0][NumPorts-1:0] out_flit_i,
    input cld_credit_t [Nodes-1:0][NumPorts-1:0] out_credit_i
);

  localparam int MaxRouters = 32;
  localparam int HoldBins = 256;
  localparam int HistoryDepth = 32;
  localparam int CreditDelay = 3;
  localparam int ExpressSlack = 16;

  typedef struct packed {
    int id;
    logic head;
    logic tail;
    longint arrive;
  } queued_flit_t;

  typedef struct packed {
    longint sent;
    int id;
    int vc;
    int from_port;
    logic head;
    logic tail;
    longint inject;
    longint arrive;
  } history_t;

  // Routes from the model, set by the harness
  logic [NumDirs-1:0] route_mask[Nodes][Nodes];
  int route_escape[NumClasses][Nodes][Nodes];

  // Packets in the mesh, by identifier
  cld_packet_track tracks[int];

  // Input VC contents as seen on the links
  queued_flit_t input_queue[Nodes][NumPorts][NumVcs][$];
  longint front_since[Nodes][NumPorts][NumVcs];
  int input_packet[Nodes][NumPorts][NumVcs];
  int assigned_port[Nodes][NumPorts][NumVcs];
  int assigned_vc[Nodes][NumPorts][NumVcs];

  // Output VC state, with credits both as on the link and as allocation sees them
  int holder[Nodes][NumPorts][NumVcs];
  int source_port[Nodes][NumPorts][NumVcs];
  int source_vc[Nodes][NumPorts][NumVcs];
  int credit_count[Nodes][NumPorts][NumVcs];
  int credit_view[Nodes][NumPorts][NumVcs];
  longint hold_start[Nodes][NumPorts][NumVcs];
  bit hold_open[Nodes][NumPorts][NumVcs];
  int hold_flits[Nodes][NumPorts][NumVcs];
  longint tail_cycle[Nodes][NumPorts][NumVcs];
  int tail_source[Nodes][NumPorts][NumVcs];
  cld_credit_t [Nodes-1:0][NumPorts-1:0] credit_delay[CreditDelay];
  history_t history[Nodes][NumPorts][HistoryDepth];
  int history_next[Nodes][NumPorts];

  // Window counters
  longint window_start = 0;
  longint window_end = 0;
  longint link_flits[Nodes][NumPorts][NumVcs];
  longint vc_busy[Nodes][NumPorts][NumVcs];
  longint idle_cycles[Nodes][NumPorts];
  longint loss_cycles[Nodes][NumPorts];
  longint loss_unmatched[Nodes][NumPorts];
  longint head_hops[3];
  longint flit_hops[3];
  longint fallback_at[MaxRouters];
  longint fallback_node[Nodes];
  longint adaptive_ejected;
  longint fallen_ejected;
  longint hold_count;
  longint hold_sum;
  longint hold_after_tail_sum;
  longint hold_by_report;
  longint hold_bins[HoldBins];
  longint hold_count_at[MaxPacketFlits+1];
  longint hold_sum_at[MaxPacketFlits+1];
  longint hold_low_at[MaxPacketFlits+1];
  longint hold_high_at[MaxPacketFlits+1];
  longint hold_early_grants;

  // Heads on the link in the cycle right after the tail before them on their
  // output VC, from the same input VC as that tail or from another one
  longint next_heads_same[3] = '{0, 0, 0};
  longint next_heads_other[3] = '{0, 0, 0};

  // Checks and the worst express packet
  int mismatches = 0;
  int express_count = 0;
  int express_worst_margin = 1000;
  int express_passed = 0;
  cld_packet_track express_worst;

  // Heads of other input ports granted the escape VC that a waiting escape
  // head asked for, by the waiting packet
  localparam int EscapePassLimit = 8;
  int escape_passed[int];
  int escape_passed_worst = 0;

  // Fall-backs over the whole run, at the source router and further on
  longint fallback_source = 0;
  longint fallback_midroute = 0;

  // Loop up to variables, which Verilator does not unroll
  int node_limit = Nodes;
  int port_limit = NumPorts;
  int vc_limit = NumVcs;
  int history_limit = HistoryDepth;

  // Ports of each node, and the inputs that sent a flit in this cycle
  bit [NumPorts-1:0] present[Nodes];
  bit [NumPorts-1:0] facing_region[Nodes];
  bit [NumPorts-1:0] port_sent[Nodes];
  bit [NumPorts-1:0] port_sent_express[Nodes];

  function automatic void complain(string message);
    mismatches++;
    if (mismatches <= 20) $display("ERROR monitor [%0d]: %s", cycle_i, message);
  endfunction

  function automatic string port_name(int port);
    case (port)
      PortNorth: return "N";
      PortEast:  return "E";
      PortSouth: return "S";
      PortWest:  return "W";
      default:   return "L";
    endcase
  endfunction

  function automatic string node_name(int node);
    return $sformatf("(%0d,%0d)", node_x(CFG, node), node_y(CFG, node));
  endfunction

  // Tell whether a port leaves the mesh (local or access point)
  function automatic bit leaves_mesh(int node, int port);
    return port == PortLocal || facing_region[node][port];
  endfunction

  function automatic bit in_window(longint at);
    return at >= window_start && at < window_end;
  endfunction

  function automatic void set_route(int node, int dest, int mask, int request_escape,
                                    int response_escape);
    route_mask[node][dest]      = NumDirs'(mask);
    route_escape[0][node][dest] = request_escape;
    route_escape[1][node][dest] = response_escape;
  endfunction

  // Clear the state of the links, with every credit at home
  initial begin
    for (int n = 0; n < node_limit; n++) begin
      present[n] = port_present(CFG, n);
      facing_region[n] = port_region(CFG, n);
      for (int p = 0; p < port_limit; p++) begin
        history_next[n][p] = 0;
        for (int vc = 0; vc < vc_limit; vc++) begin
          front_since[n][p][vc] = 0;
          input_packet[n][p][vc] = -1;
          assigned_port[n][p][vc] = -1;
          assigned_vc[n][p][vc] = -1;
          holder[n][p][vc] = -1;
          credit_count[n][p][vc] = VcDepth;
          credit_view[n][p][vc] = VcDepth;
          hold_open[n][p][vc] = 1'b0;
          tail_cycle[n][p][vc] = 0;
          tail_source[n][p][vc] = -1;
        end
      end
    end
    foreach (credit_delay[i]) credit_delay[i] = '0;
    clear_counters();
  end

  function automatic void clear_counters();
    foreach (link_flits[n, p, vc]) begin
      link_flits[n][p][vc] = 0;
      vc_busy[n][p][vc] = 0;
    end
    foreach (idle_cycles[n, p]) begin
      idle_cycles[n][p] = 0;
      loss_cycles[n][p] = 0;
      loss_unmatched[n][p] = 0;
    end
    head_hops = '{0, 0, 0};
    flit_hops = '{0, 0, 0};
    foreach (fallback_at[i]) fallback_at[i] = 0;
    foreach (fallback_node[i]) fallback_node[i] = 0;
    foreach (hold_bins[i]) hold_bins[i] = 0;
    adaptive_ejected = 0;
    fallen_ejected = 0;
    hold_count = 0;
    hold_sum = 0;
    hold_after_tail_sum = 0;
    hold_by_report = 0;
    hold_early_grants = 0;
    foreach (hold_count_at[i]) begin
      hold_count_at[i] = 0;
      hold_sum_at[i] = 0;
      hold_low_at[i] = HoldBins;
      hold_high_at[i] = 0;
    end
  endfunction

  function automatic void start_window(longint first, longint last);
    clear_counters();
    window_start = first;
    window_end   = last;
  endfunction

  // ---------------------------------------------------------------------------
  // Allocation reports

  // Reports and credits are taken two cycles late, in the cycle in which the
  // heads granted with them appear on the links, so that every step below
  // works in the time of the upstream allocator
  localparam int ReportDelay = 2;
  cld_credit_t [Nodes-1:0][NumPorts-1:0] report_delay[ReportDelay];

  // Per adaptive output VC on a router link: the head not yet reported (or
  // -1), the cycle it was on the link and its destination, and the credits
  // as the allocator counts them
  int unreported[Nodes][NumPorts][NumClasses];
  longint unreported_sent[Nodes][NumPorts][NumClasses];
  int unreported_dst_node[Nodes][NumPorts][NumClasses];
  int unreported_dst_port[Nodes][NumPorts][NumClasses];
  longint report_at[Nodes][NumPorts][NumClasses];
  int grant_credits[Nodes][NumPorts][NumVcs];
  longint reports_seen = 0;
  longint reuse_grants = 0;

  // Latest departure of each packet, kept a few cycles past its ejection
  int depart_node[int];
  longint depart_head[int];
  longint depart_tail[int];
  int forget_id[$];
  longint forget_at[$];

  initial begin
    for (int n = 0; n < node_limit; n++) begin
      for (int p = 0; p < port_limit; p++) begin
        for (int c = 0; c < NumClasses; c++) begin
          unreported[n][p][c] = -1;
          report_at[n][p][c]  = -1;
        end
        for (int vc = 0; vc < vc_limit; vc++) grant_credits[n][p][vc] = VcDepth;
      end
    end
    foreach (report_delay[i]) report_delay[i] = '0;
  end

  function automatic bit router_link(int node, int port);
    return present[node][port] && !leaves_mesh(node, port);
  endfunction

  // Check one report against the head it belongs to, in link cycle at
  function automatic void take_report(int node, int port, int cls, longint at);
    int id = unreported[node][port][cls];
    int next_node = neighbour(CFG, node, port);
    bit to_access_point;
    if (id < 0) begin
      complain($sformatf(
               "router %s port %s got a class %0d report with no head outstanding",
               node_name(
                   node
               ),
               port_name(
                   port
               ),
               cls
               ));
      return;
    end
    reports_seen++;
    to_access_point = next_node == unreported_dst_node[node][port][cls] &&
        facing_region[next_node][unreported_dst_port[node][port][cls]];

    // A report leaves at the earliest one cycle after the head's first stage 1
    if (at < unreported_sent[node][port][cls] + 2) begin
      complain($sformatf("packet %0d reported to router %s in cycle %0d, %0d cycles after its head",
                         id, node_name(node), at, at - unreported_sent[node][port][cls]));
    end

    // An access-point allocation is reported with the tail's switch grant,
    // and any other no later than the head's switch grant
    if (to_access_point) begin
      if (!depart_node.exists(id) || depart_node[id] != next_node || depart_tail[id] != at + 1) begin
        complain($sformatf(
                 "packet %0d to an access point at %s reported in cycle %0d, its tail left in %0d",
                 id,
                 node_name(
                     next_node
                 ),
                 at,
                 depart_node.exists(
                     id
                 ) && depart_node[id] == next_node ? depart_tail[id] : -1
                 ));
      end
    end else if (depart_node.exists(id) && depart_node[id] == next_node && depart_head[id] <= at) begin
      complain($sformatf("packet %0d reported by %s in cycle %0d after its head left in %0d", id,
                         node_name(next_node), at, depart_head[id]));
    end
    unreported[node][port][cls] = -1;
    report_at[node][port][cls]  = at;
  endfunction

  // Follow the reports and check the grants of adaptive heads on router links
  function automatic void reuse_step();
    cld_credit_t late[Nodes-1:0][NumPorts-1:0];
    longint at = cycle_i - ReportDelay;

    // Forget departures of packets that left the mesh
    while (forget_at.size() > 0 && forget_at[0] <= cycle_i) begin
      int id = forget_id.pop_front();
      void'(forget_at.pop_front());
      if (depart_node.exists(id)) begin
        depart_node.delete(id);
        depart_head.delete(id);
        depart_tail.delete(id);
      end
    end
    for (int n = 0; n < node_limit; n++) begin
      for (int p = 0; p < port_limit; p++) late[n][p] = report_delay[ReportDelay-1][n][p];
    end
    for (int i = ReportDelay - 1; i > 0; i--) report_delay[i] = report_delay[i-1];
    report_delay[0] = out_credit_i;

    for (int n = 0; n < node_limit; n++) begin
      if (!node_live(CFG, n)) continue;
      for (int p = 0; p < port_limit; p++) begin
        cld_flit_t flit = out_flit_i[n][p];
        int cls = int'(flit.vc) / 3;
        if (!router_link(n, p)) continue;

        // Grant of an adaptive head, made with the state before this cycle's reports
        if (flit.valid && flit.head && int'(flit.vc) % 3 == KindAdaptive) begin
          if (unreported[n][p][cls] >= 0 && grant_credits[n][p][flit.vc] < VcDepth) begin
            complain($sformatf(
                     "router %s port %s VC %0d granted packet %0d with packet %0d unreported and %0d credits",
                     node_name(n), port_name(p), flit.vc, header_id(flit),
                     unreported[n][p][cls], grant_credits[n][p][flit.vc]));
          end
          if (grant_credits[n][p][flit.vc] < VcDepth) reuse_grants++;
        end

        // Reports and credits of the grant cycle
        if (late[n][p].valid) begin
          if (grant_credits[n][p][late[n][p].vc] < VcDepth) grant_credits[n][p][late[n][p].vc]++;
        end
        for (int c = 0; c < NumClasses; c++) if (late[n][p].report[c]) take_report(n, p, c, at);

        // A free VC with every credit back has no head unreported
        for (int c = 0; c < NumClasses; c++) begin
          int vc = c * 3 + KindAdaptive;
          if (unreported[n][p][c] >= 0 && holder[n][p][vc] < 0 &&
              grant_credits[n][p][vc] == VcDepth && !(flit.valid && int'(flit.vc) == vc)) begin
            complain($sformatf(
                     "router %s port %s VC %0d has every credit back with packet %0d unreported",
                     node_name(n), port_name(p), vc, unreported[n][p][c]));
            unreported[n][p][c] = -1;
          end
        end

        // Charge the flit and mark its head unreported
        if (!flit.valid) continue;
        grant_credits[n][p][flit.vc]--;
        if (flit.head && int'(flit.vc) % 3 == KindAdaptive) begin
          cld_header_t header = flit.payload[HeaderWidth-1:0];
          unreported[n][p][cls] = header_id(flit);
          unreported_sent[n][p][cls] = cycle_i;
          unreported_dst_node[n][p][cls] = int'(header.dst.node);
          unreported_dst_port[n][p][cls] = int'(header.dst.port);
        end
      end
    end
  endfunction

  function automatic int header_id(cld_flit_t flit);
    cld_header_t header = flit.payload[HeaderWidth-1:0];
    return int'(header.addr);
  endfunction

  // Record where and when a packet's head and tail last left a router
  function automatic void record_departure(int node, int port, cld_flit_t flit, int id);
    depart_node[id] = node;
    if (flit.head) depart_head[id] = cycle_i;
    if (flit.tail) depart_tail[id] = cycle_i;
    if (flit.tail && leaves_mesh(node, port)) begin
      forget_id.push_back(id);
      forget_at.push_back(cycle_i + 2 * ReportDelay + 2);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Usable output check

  // An output VC as allocation sees it
  // Take an output VC as free from the allocation cycle after its last tail
  // was granted, one cycle before that tail is on the link, because the switch
  // grant of the tail frees the VC state in its own cycle
  function automatic bit vc_free(int node, int port, int vc, longint at);
    return holder[node][port][vc] < 0 && tail_cycle[node][port][vc] <= at + 1;
  endfunction

  function automatic bit vc_ready(int node, int port, int vc, longint at);
    return vc_free(node, port, vc, at) && credit_view[node][port][vc] > 0;
  endfunction

  // Reports are taken in the cycle in which they are on the link plus
  // ReportDelay, one cycle before allocation can use them, so a report of
  // link cycle at counts only from allocation cycle at+1
  function automatic bit head_reported(int node, int port, int cls, longint at);
    return unreported[node][port][cls] < 0 && report_at[node][port][cls] < at;
  endfunction

  function automatic bit adaptive_grantable(int node, int port, int vc, longint at);
    if (!vc_free(node, port, vc, at)) return 1'b0;
    return leaves_mesh(node, port) || credit_view[node][port][vc] == VcDepth ||
        head_reported(node, port, vc / 3, at);
  endfunction

  // Tell whether the front flit of an input VC could have left on an output
  // in allocation cycle at, by the selection rules of the specification
  function automatic bit could_use(int node, int in_port, int vc, queued_flit_t front, int port,
                                   longint at);
    cld_packet_track track;
    int kind = vc % 3;
    int base = vc - kind;
    int escape;
    logic [NumPorts-1:0] considered;
    bit any_qualifies = 1'b0;
    longint waited;

    // Continue a packet on the output VC it holds
    if (!front.head) begin
      return assigned_port[node][in_port][vc] == port &&
          credit_view[node][port][assigned_vc[node][in_port][vc]] > 0;
    end
    if (!tracks.exists(front.id)) return 1'b0;
    track = tracks[front.id];
    if (node == track.dst_node) begin
      escape = track.dst_port;
      considered = '0;
      considered[track.dst_port] = 1'b1;
    end else begin
      escape = route_escape[track.cls][node][track.dst_node];
      considered = NumPorts'(route_mask[node][track.dst_node]);
    end

    // Escape and express heads use the escape port alone
    if (kind != KindAdaptive) return port == escape && vc_ready(node, port, vc, at);

    // Adaptive heads qualify on a grantable VC with a credit, or fall back
    for (int p = 0; p < port_limit; p++) begin
      if (!considered[p]) continue;
      if (adaptive_grantable(node, p, vc, at) && credit_view[node][p][vc] > 0) any_qualifies = 1'b1;
    end
    if (considered[port] && adaptive_grantable(node, port, vc, at)) begin
      if (credit_view[node][port][vc] > 0) return 1'b1;
    end
    waited = at - front.arrive - 1;
    if (front_since[node][in_port][vc] > front.arrive + 1)
      waited = at - front_since[node][in_port][vc];
    if (port != escape || any_qualifies) return 1'b0;
    if (considered != '0 && waited < patience_i) return 1'b0;
    return vc_ready(node, port, base + KindEscape, at);
  endfunction

  // Count the outputs that stayed idle in allocation cycle at while a front
  // flit could have used them
  function automatic void count_loss(longint now);
    longint at = now - 2;
    for (int n = 0; n < node_limit; n++) begin
      if (!node_live(CFG, n)) continue;
      for (int o = 0; o < port_limit; o++) begin
        bit usable = 1'b0;
        bit unmatched = 1'b0;
        if (!present[n][o] || out_flit_i[n][o].valid) continue;
        idle_cycles[n][o]++;
        for (int p = 0; p < port_limit; p++) begin
          for (int vc = 0; vc < vc_limit; vc++) begin
            queued_flit_t front;
            if (input_queue[n][p][vc].size() == 0) continue;
            front = input_queue[n][p][vc][0];
            if (front.arrive + 1 > at || front_since[n][p][vc] > at) continue;
            if (!could_use(n, p, vc, front, o, at)) continue;
            usable = 1'b1;
            if (!port_sent[n][p]) unmatched = 1'b1;
          end
        end
        if (usable) loss_cycles[n][o]++;
        if (unmatched) loss_unmatched[n][o]++;
      end
    end
  endfunction

  // Tell whether the front flit of an express VC could have left on an output
  // in allocation cycle at, on any output when port is negative
  function automatic bit express_ready(int node, int in_port, int vc, int port, longint at);
    queued_flit_t front;
    if (input_queue[node][in_port][vc].size() == 0) return 1'b0;
    front = input_queue[node][in_port][vc][0];
    if (front.arrive + 1 > at || front_since[node][in_port][vc] > at) return 1'b0;
    for (int o = 0; o < port_limit; o++) begin
      if (port >= 0 && o != port) continue;
      if (present[node][o] && could_use(node, in_port, vc, front, o, at)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Find express front flits that could have used an output which a
  // best-effort flit took in the same allocation cycle
  // Only an express flit that was the sole express candidate of its input port
  // and of its output VC counts. Otherwise the allocators may have given the
  // input port or the output VC to the other express flit by age, which the
  // links do not show until a cycle later.
  function automatic void check_express_priority(longint now);
    longint at = now - 2;
    for (int n = 0; n < node_limit; n++) begin
      if (!node_live(CFG, n)) continue;
      for (int o = 0; o < port_limit; o++) begin
        cld_flit_t flit = out_flit_i[n][o];
        if (!present[n][o] || !flit.valid || int'(flit.vc) % 3 == KindExpress) continue;
        for (int p = 0; p < port_limit; p++) begin
          for (int vc = KindExpress; vc < vc_limit; vc += 3) begin
            queued_flit_t front;
            bit rival = 1'b0;
            if (!express_ready(n, p, vc, o, at)) continue;

            // Skip an input port whose other express VC sent or could send
            if (port_sent_express[n][p] || express_ready(n, p, (vc + 3) % NumVcs, -1, at)) continue;

            // Skip an output VC that an express head of another input could take
            for (int q = 0; q < port_limit; q++) begin
              if (q != p && express_ready(n, q, vc, o, at)) rival = 1'b1;
            end
            if (rival) continue;

            front = input_queue[n][p][vc][0];
            express_passed++;
            if (express_passed <= 10 && tracks.exists(front.id)) tracks[front.id].flagged = 1'b1;
            if (express_passed <= 10) begin
              $display(
                  "monitor [%0d]: express packet %0d at router %s port %s (on the link at %0d) could have used port %s with %0d credits (last tail on it at %0d), which VC %0d took",
                  now, front.id, node_name(n), port_name(p), front.arrive, port_name(o),
                  credit_view[n][o][vc], tail_cycle[n][o][vc], flit.vc);
            end
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Figure checks

  // A test can open a window of its own from the first injected flit and give
  // the figures the window must show, worked out by hand for its traffic
  int figure_after = -1;
  int figure_cycles = 0;
  real expect_fallback = -1.0;
  real expect_fallback_tolerance = 0.0;
  int expect_fallback_router = 0;
  int expect_hold_flits = 0;
  real expect_hold_mean = 0.0;
  real expect_hold_tolerance = 0.05;
  int expect_hold_low = 0;
  int expect_hold_high = HoldBins;
  bit figure_window_set = 1'b0;

  initial begin
    if (!$value$plusargs("figure_after=%d", figure_after)) figure_after = -1;
    if (!$value$plusargs("figure_cycles=%d", figure_cycles)) figure_cycles = 2000;
    if (!$value$plusargs("expect_fallback=%f", expect_fallback)) expect_fallback = -1.0;
    void'($value$plusargs("expect_fallback_tolerance=%f", expect_fallback_tolerance));
    void'($value$plusargs("expect_fallback_router=%d", expect_fallback_router));
    void'($value$plusargs("expect_hold_flits=%d", expect_hold_flits));
    void'($value$plusargs("expect_hold_mean=%f", expect_hold_mean));
    void'($value$plusargs("expect_hold_tolerance=%f", expect_hold_tolerance));
    void'($value$plusargs("expect_hold_low=%d", expect_hold_low));
    void'($value$plusargs("expect_hold_high=%d", expect_hold_high));
  end

  // Open the figure window once traffic has started
  function automatic void figure_start();
    if (figure_after < 0 || figure_window_set) return;
    figure_window_set = 1'b1;
    start_window(cycle_i + figure_after, cycle_i + figure_after + figure_cycles);
    $display("monitor: figure window from cycle %0d to %0d", window_start, window_end);
  endfunction

  // Compare the figures of the window with the expected ones
  function automatic void figure_check();
    real share;
    real mean;
    if (!figure_window_set || cycle_i != window_end) return;
    share = 100.0 * fallback_share();
    $display("monitor: figure check: %0d of %0d adaptive packets fell back (%.2f%%)",
             fallen_ejected, adaptive_ejected, share);
    print_next_heads();
    if (expect_fallback >= 0.0) begin
      if (adaptive_ejected == 0) complain("figure check: no adaptive packet ejected in the window");
      else if (share < expect_fallback - expect_fallback_tolerance ||
               share > expect_fallback + expect_fallback_tolerance)
        complain($sformatf("figure check: fall-back share %.2f%%, expected %.2f%%", share,
                           expect_fallback));
      if (expect_fallback_router > 0) begin
        longint fallbacks = 0;
        foreach (fallback_at[i]) fallbacks += fallback_at[i];
        if (fallback_at[expect_fallback_router] != fallbacks)
          complain($sformatf("figure check: %0d of %0d fall-backs at router %0d",
                             fallback_at[expect_fallback_router], fallbacks,
                             expect_fallback_router));
      end
    end
    if (expect_hold_flits > 0) begin
      int flits = expect_hold_flits;
      mean = hold_mean_at(flits);
      $display(
          "monitor: figure check: %0d holds of %0d-flit packets, mean %.3f cycles, from %0d to %0d",
          hold_count_at[flits], flits, mean, hold_low_at[flits], hold_high_at[flits]);
      if (hold_count_at[flits] < 10) begin
        complain($sformatf("figure check: only %0d holds of %0d-flit packets", hold_count_at[flits],
                           flits));
      end else begin
        if (mean < expect_hold_mean - expect_hold_tolerance ||
            mean > expect_hold_mean + expect_hold_tolerance)
          complain($sformatf("figure check: mean hold %.3f cycles, expected %.3f", mean,
                             expect_hold_mean));
        if (hold_low_at[flits] < expect_hold_low || hold_high_at[flits] > expect_hold_high)
          complain($sformatf("figure check: holds from %0d to %0d cycles, expected %0d to %0d",
                             hold_low_at[flits], hold_high_at[flits], expect_hold_low,
                             expect_hold_high));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Link events

  // Check and record one head leaving a router
  function automatic void head_leaves(int node, int port, cld_flit_t flit, int id);
    cld_packet_track track;
    cld_hop_record hop;
    int kind = int'(flit.vc) % 3;
    bit last = leaves_mesh(node, port);
    if (!tracks.exists(id)) begin
      complain($sformatf("head of packet %0d leaves router %s unseen", id, node_name(node)));
      return;
    end
    track = tracks[id];
    if (track.node != node) begin
      complain(
          $sformatf(
          "packet %0d leaves router %s but entered %s", id, node_name(node), node_name(track.node)
          ));
      return;
    end

    // Check the VC kind and port against the tables
    if (int'(flit.vc) / 3 != track.cls) complain($sformatf("packet %0d changed class", id));
    if (track.kind != KindAdaptive && kind != track.kind) begin
      complain(
          $sformatf(
          "packet %0d left VC kind %0d for %0d at router %s", id, track.kind, kind, node_name(node)
          ));
    end
    if (node == track.dst_node) begin
      if (port != track.dst_port) complain($sformatf("packet %0d missed its destination port", id));
    end else if (kind == KindAdaptive) begin
      if (port >= NumDirs || !route_mask[node][track.dst_node][port]) begin
        complain($sformatf(
                 "adaptive packet %0d left router %s on port %s outside its mask",
                 id,
                 node_name(
                     node
                 ),
                 port_name(
                     port
                 )
                 ));
      end
    end else if (port != route_escape[track.cls][node][track.dst_node]) begin
      complain($sformatf(
               "packet %0d left router %s on port %s off its escape route",
               id,
               node_name(
                   node
               ),
               port_name(
                   port
               )
               ));
    end

    // Count hops and the router where adaptive packets fall back
    track.routers++;
    if (!last) track.hops++;
    if (in_window(cycle_i) && !last) head_hops[kind]++;
    if (track.start_kind == KindAdaptive && kind == KindEscape && track.fallback_router == 0) begin
      track.fallback_router = track.routers;
      if (track.routers == 1) fallback_source++;
      else fallback_midroute++;
      if (in_window(cycle_i)) begin
        fallback_at[track.routers<MaxRouters?track.routers : MaxRouters-1]++;
        fallback_node[node]++;
      end
    end
    track.kind = kind;

    // Record the hop of an express packet with what used its output meanwhile
    if (track.start_kind == KindExpress) begin
      hop = new();
      hop.node = node;
      hop.in_port = track.in_port;
      hop.out_port = port;
      hop.vc = int'(flit.vc);
      hop.arrive = track.arrive;
      hop.depart = cycle_i;
      hop.contenders = "";
      for (int i = 0; i < history_limit; i++) begin
        history_t entry = history[node][port][(history_next[node][port]+i)%HistoryDepth];
        string what = "body";
        if (entry.sent <= track.arrive + 2 || entry.sent >= cycle_i) continue;
        if (entry.head) begin
          what = $sformatf("head injected %0d arrived %0d", entry.inject, entry.arrive);
        end
        if (entry.tail) what = {what, " tail"};
        hop.contenders = {
          hop.contenders,
          $sformatf(
              " [%0d] packet %0d from %s VC %0d %s",
              entry.sent,
              entry.id,
              port_name(
                  entry.from_port
              ),
              entry.vc,
              what
          )
        };
      end
      track.path.push_back(hop);
    end
  endfunction

  // Count a grant of an escape output VC against every escape head of
  // another input port that has waited at the front of its VC for it. The
  // specification grants such a head before each other port has won the VC
  // twice, so more than eight passes break its bound. A head counts only
  // from three cycles after it reached the front, which leaves out grants
  // that it could not have seen.
  function automatic void count_escape_passes(int node, int port, int vc, int from_port);
    longint granted = cycle_i - 2;
    for (int p = 0; p < port_limit; p++) begin
      queued_flit_t front;
      cld_packet_track track;
      int wanted;
      if (p == from_port || input_queue[node][p][vc].size() == 0) continue;
      front = input_queue[node][p][vc][0];
      if (!front.head || !tracks.exists(front.id)) continue;
      if (front.arrive + 3 > granted || front_since[node][p][vc] + 3 > granted) continue;
      track = tracks[front.id];
      wanted = node == track.dst_node ? track.dst_port :
          route_escape[track.cls][node][track.dst_node];
      if (wanted != port) continue;
      if (!escape_passed.exists(front.id)) escape_passed[front.id] = 0;
      escape_passed[front.id]++;
      if (escape_passed[front.id] > escape_passed_worst) escape_passed_worst = escape_passed[front.id];
      if (escape_passed[front.id] == EscapePassLimit + 1) begin
        complain($sformatf(
                 "escape packet %0d at router %s port %s passed %0d times for port %s VC %0d",
                 front.id,
                 node_name(
                     node
                 ),
                 port_name(
                     p
                 ),
                 escape_passed[front.id],
                 port_name(
                     port
                 ),
                 vc
                 ));
      end
    end
  endfunction

  // Print the packets queued at an input VC and the output VCs of the router
  function automatic void print_input(int node, int port, int vc);
    string line = "";
    foreach (input_queue[node][port][vc][i]) begin
      queued_flit_t entry = input_queue[node][port][vc][i];
      line = {line, $sformatf(" %0d%s%s", entry.id, entry.head ? "h" : "", entry.tail ? "t" : "")};
    end
    $display("    input queue, front first:%s (front since %0d)", line, front_since[node][port][vc]);
    for (int p = 0; p < port_limit; p++) begin
      if (!present[node][p]) continue;
      line = "";
      for (int v = 0; v < vc_limit; v++) begin
        line = {line, $sformatf(" VC %0d held by %0d with %0d credits,", v, holder[node][p][v],
                                credit_count[node][p][v])};
      end
      $display("    output %s:%s", port_name(p), line);
    end
  endfunction

  // Keep the express packet with the least margin; the sink sees a flit one
  // cycle after the injection link, so the sink latency is one more
  function automatic void express_ejected(cld_packet_track track);
    int latency = int'(cycle_i - track.inject) + 1;
    int margin = 3 * track.hops + ExpressSlack - latency;
    express_count++;
    if (margin < express_worst_margin) begin
      express_worst_margin = margin;
      express_worst = track;
    end
    if (margin < 0 || track.flagged) print_trace(track);
  endfunction

  function automatic void print_trace(cld_packet_track track);
    int latency = int'(track.eject - track.inject) + 1;
    $display(
        "express trace: packet %0d from node %s to node %s port %s, %0d hops, %0d cycles, bound %0d",
        track.id, node_name(track.src_node), node_name(track.dst_node), port_name(track.dst_port),
        track.hops, latency, 3 * track.hops + ExpressSlack);
    $display("express trace:   on the injection link at %0d, on the ejection link at %0d",
             track.inject, track.eject);
    foreach (track.path[i]) print_hop(track.path[i]);
  endfunction

  function automatic void print_hop(cld_hop_record hop);
    int wait_cycles = int'(hop.depart - hop.arrive) - 3;
    string used = "";
    if (wait_cycles > 0) used = ", output used by:";
    $display("express trace:   router %s in %s arrives %0d leaves %0d on %s VC %0d, waited %0d%s",
             node_name(hop.node), port_name(hop.in_port), hop.arrive, hop.depart, port_name(
             hop.out_port), hop.vc, wait_cycles, used);
    if (wait_cycles > 0) $display("express trace:    %s", hop.contenders);
  endfunction

  function automatic void print_worst();
    if (express_count == 0) return;
    $display("monitor: %0d express packets, worst margin to 3h+16 is %0d cycles", express_count,
             express_worst_margin);
    $display(
        "monitor: %0d cycles in which a best-effort flit took an output that a waiting express flit could use",
        express_passed);
    print_trace(express_worst);
  endfunction

  // Follow every flit leaving a router
  function automatic void flit_leaves(int node, int port);
    cld_flit_t flit = out_flit_i[node][port];
    cld_header_t header;
    cld_packet_track track;
    int vc = int'(flit.vc);
    int id;
    int in_port;
    int in_vc;
    queued_flit_t front;

    // Name the packet and its input VC
    if (flit.head) begin
      header = flit.payload[HeaderWidth-1:0];
      id = int'(header.addr);
      if (holder[node][port][vc] >= 0) begin
        complain($sformatf(
                 "head of packet %0d on router %s port %s VC %0d held by packet %0d",
                 id,
                 node_name(
                     node
                 ),
                 port_name(
                     port
                 ),
                 vc,
                 holder[node][port][vc]
                 ));
      end
      if (!tracks.exists(id)) begin
        complain($sformatf("unknown packet %0d leaves router %s", id, node_name(node)));
        return;
      end
      track   = tracks[id];
      in_port = track.in_port;
      in_vc   = track.in_vc;
    end else begin
      id = holder[node][port][vc];
      in_port = source_port[node][port][vc];
      in_vc = source_vc[node][port][vc];
      if (id < 0) begin
        complain(
            $sformatf(
            "body flit on free VC %0d of router %s port %s", vc, node_name(node), port_name(port)));
        return;
      end
    end
    if (in_port < 0 || input_queue[node][in_port][in_vc].size() == 0) begin
      complain($sformatf("packet %0d leaves router %s with nothing queued", id, node_name(node)));
      return;
    end
    front = input_queue[node][in_port][in_vc].pop_front();
    record_departure(node, port, flit, id);
    front_since[node][in_port][in_vc] = cycle_i - 1;
    port_sent[node][in_port] = 1'b1;
    if (in_vc % 3 == KindExpress) port_sent_express[node][in_port] = 1'b1;
    if (front.id != id || front.head != flit.head || front.tail != flit.tail) begin
      complain($sformatf("router %s sent packet %0d out of its input VC order", node_name(node), id
               ));
    end
    if (credit_count[node][port][vc] == 0) begin
      complain(
          $sformatf(
          "router %s port %s VC %0d sent without a credit", node_name(node), port_name(port), vc));
    end
    if (flit.head) begin
      head_leaves(node, port, flit, id);
      if (escape_passed.exists(id)) escape_passed.delete(id);
      if (vc % 3 == KindEscape) count_escape_passes(node, port, vc, in_port);
    end

    // Keep the output's recent flits for express traces
    history[node][port][history_next[node][port]] = '{
        sent: cycle_i,
        id: id,
        vc: vc,
        from_port: in_port,
        head: flit.head,
        tail: flit.tail,
        inject: tracks.exists(id) ? tracks[id].inject : -1,
        arrive: tracks.exists(id) ? tracks[id].arrive : -1
    };
    history_next[node][port] = (history_next[node][port] + 1) % HistoryDepth;

    // Count the flit and link the output VC to its input VC
    if (in_window(cycle_i)) begin
      link_flits[node][port][vc]++;
      if (!leaves_mesh(node, port)) flit_hops[vc%3]++;
    end
    if (flit.head) begin
      assigned_port[node][in_port][in_vc] = port;
      assigned_vc[node][in_port][in_vc] = vc;
      source_port[node][port][vc] = in_port;
      source_vc[node][port][vc] = in_vc;
    end
    if (flit.tail) begin
      assigned_port[node][in_port][in_vc] = -1;
      assigned_vc[node][in_port][in_vc]   = -1;
    end

    // Let the packet leave the mesh with its tail
    if (flit.tail && leaves_mesh(node, port) && tracks.exists(id)) begin
      track = tracks[id];
      track.eject = cycle_i;
      if (in_window(cycle_i) && track.start_kind == KindAdaptive) begin
        adaptive_ejected++;
        if (track.fallback_router > 0) fallen_ejected++;
      end
      if (track.start_kind == KindExpress) express_ejected(track);
      tracks.delete(id);
    end
  endfunction

  // Take one output flit into the output VC state
  function automatic void output_sent(int node, int port);
    cld_flit_t flit = out_flit_i[node][port];
    int vc = int'(flit.vc);
    int id;
    cld_header_t header;
    if (flit.head) begin
      header = flit.payload[HeaderWidth-1:0];
      id = int'(header.addr);
      holder[node][port][vc] = id;
      hold_start[node][port][vc] = cycle_i;
      hold_flits[node][port][vc] = 0;
      hold_open[node][port][vc] = vc % 3 == KindAdaptive && !leaves_mesh(node, port);
      if (tail_cycle[node][port][vc] == cycle_i - 1) begin
        if (tail_source[node][port][vc] == source_port[node][port][vc] * NumVcs +
            source_vc[node][port][vc])
          next_heads_same[vc%3]++;
        else next_heads_other[vc%3]++;
      end
    end
    hold_flits[node][port][vc]++;
    if (flit.tail) begin
      holder[node][port][vc] = -1;
      tail_cycle[node][port][vc] = cycle_i;
      tail_source[node][port][vc] = source_port[node][port][vc] * NumVcs + source_vc[node][port][vc];
    end
    credit_count[node][port][vc]--;
    credit_view[node][port][vc]--;
  endfunction

  // Take one flit arriving at a router input
  function automatic void flit_arrives(int node, int port);
    cld_flit_t flit = in_flit_i[node][port];
    int vc = int'(flit.vc);
    int id;
    cld_header_t header;
    cld_packet_track track;
    if (flit.head) begin
      header = flit.payload[HeaderWidth-1:0];
      id = int'(header.addr);
      input_packet[node][port][vc] = id;

      // Start following a packet on its injection link
      if (leaves_mesh(node, port)) begin
        figure_start();
        track = new();
        track.id = id;
        track.src_node = node;
        track.dst_node = int'(header.dst.node);
        track.dst_port = int'(header.dst.port);
        track.cls = vc / 3;
        track.start_kind = vc % 3;
        track.kind = vc % 3;
        track.inject = cycle_i;
        tracks[id] = track;
      end else if (!tracks.exists(id)) begin
        complain($sformatf("unknown packet %0d enters router %s", id, node_name(node)));
        return;
      end
      track = tracks[id];
      track.node = node;
      track.in_port = port;
      track.in_vc = vc;
      track.arrive = cycle_i;
    end else begin
      id = input_packet[node][port][vc];
    end
    if (input_queue[node][port][vc].size() == 0) front_since[node][port][vc] = cycle_i;
    input_queue[node][port][vc].push_back('{id: id, head: flit.head, tail: flit.tail,
                                          arrive: cycle_i});
    if (input_queue[node][port][vc].size() > VcDepth) begin
      complain($sformatf(
               "router %s port %s VC %0d holds more than %0d flits",
               node_name(
                   node
               ),
               port_name(
                   port
               ),
               vc,
               VcDepth
               ));
    end
  endfunction

  // Return credits
  function automatic void credits_return(int node, int port);
    cld_credit_t credit = out_credit_i[node][port];
    int vc = int'(credit.vc);
    if (!credit.valid) return;
    if (credit_count[node][port][vc] >= VcDepth) begin
      complain($sformatf(
               "router %s port %s VC %0d got a credit beyond the depth",
               node_name(
                   node
               ),
               port_name(
                   port
               ),
               vc
               ));
      return;
    end
    credit_count[node][port][vc]++;
  endfunction

  // Close the hold of an adaptive VC on a router link in the first allocation
  // cycle in which the VC is grantable again, or in which the router granted
  // it again. Holds are in allocation cycles, from the grant of the head
  // (two cycles before it is on the link) to that cycle.
  function automatic void close_hold(int node, int port, int vc, longint at);
    longint hold = at + ReportDelay - hold_start[node][port][vc];
    int flits = hold_flits[node][port][vc];
    hold_open[node][port][vc] = 1'b0;
    if (!in_window(hold_start[node][port][vc])) return;
    hold_count++;
    hold_sum += hold;
    hold_after_tail_sum += at + ReportDelay - tail_cycle[node][port][vc];
    if (credit_view[node][port][vc] < VcDepth) hold_by_report++;
    hold_bins[hold<HoldBins?hold : HoldBins-1]++;
    if (flits > MaxPacketFlits) flits = MaxPacketFlits;
    hold_count_at[flits]++;
    hold_sum_at[flits] += hold;
    if (hold < hold_low_at[flits]) hold_low_at[flits] = hold;
    if (hold > hold_high_at[flits]) hold_high_at[flits] = hold;
  endfunction

  // Check every open hold against the state that allocation saw in cycle at,
  // before this cycle's flits change the VC state
  function automatic void hold_step(longint now);
    longint at = now - ReportDelay;
    for (int n = 0; n < node_limit; n++) begin
      if (!node_live(CFG, n)) continue;
      for (int p = 0; p < port_limit; p++) begin
        cld_flit_t flit = out_flit_i[n][p];
        if (!router_link(n, p)) continue;
        for (int c = 0; c < NumClasses; c++) begin
          int vc = c * 3 + KindAdaptive;
          bit granted = flit.valid && flit.head && int'(flit.vc) == vc;
          if (!hold_open[n][p][vc] || holder[n][p][vc] >= 0) continue;
          if (granted && !vc_free(n, p, vc, at)) begin
            if (in_window(hold_start[n][p][vc])) hold_early_grants++;
          end
          if (granted || (adaptive_grantable(n, p, vc, at) && credit_view[n][p][vc] > 0))
            close_hold(n, p, vc, at);
        end
      end
    end
  endfunction

  // Step the model of the links once per cycle
  always @(posedge clk_i) begin
    if (enable_i) begin

      // Apply the credits that allocation can use in the cycle checked below
      for (int n = 0; n < node_limit; n++) begin
        for (int p = 0; p < port_limit; p++) begin
          cld_credit_t credit;
          credit = credit_delay[CreditDelay-1][n][p];
          if (credit.valid && credit_view[n][p][credit.vc] < VcDepth)
            credit_view[n][p][credit.vc]++;
        end
      end
      for (int i = CreditDelay - 1; i > 0; i--) credit_delay[i] = credit_delay[i-1];
      credit_delay[0] = out_credit_i;

      // Follow the allocation reports before the departures change the VC state
      reuse_step();

      // Take departures from the input VCs
      foreach (port_sent[n]) port_sent[n] = '0;
      foreach (port_sent_express[n]) port_sent_express[n] = '0;
      for (int n = 0; n < node_limit; n++) begin
        if (!node_live(CFG, n)) continue;
        for (int p = 0; p < port_limit; p++) begin
          if (present[n][p] && out_flit_i[n][p].valid) flit_leaves(n, p);
        end
      end

      // Count allocation loss and close holds before this cycle's flits change the VC state
      if (in_window(cycle_i)) count_loss(cycle_i);
      hold_step(cycle_i);
      figure_check();
      check_express_priority(cycle_i);
      for (int n = 0; n < node_limit; n++) begin
        if (!node_live(CFG, n)) continue;
        for (int p = 0; p < port_limit; p++) begin
          if (!present[n][p]) continue;
          if (out_flit_i[n][p].valid) output_sent(n, p);
          credits_return(n, p);
          if (in_window(cycle_i)) begin
            for (int vc = 0; vc < vc_limit; vc++) begin
              if (holder[n][p][vc] >= 0 || credit_count[n][p][vc] < VcDepth) vc_busy[n][p][vc]++;
            end
          end
          if (in_flit_i[n][p].valid) flit_arrives(n, p);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Report

  function automatic string link_line(string name, int node, int port, longint cycles);
    string  line = $sformatf("monitor:   %-22s", name);
    longint total = 0;
    for (int vc = 0; vc < vc_limit; vc++) total += link_flits[node][port][vc];
    line = {line, $sformatf(" %.3f |", real'(total) / real'(cycles))};
    for (int vc = 0; vc < vc_limit; vc++) begin
      line = {line, $sformatf(" %.3f", real'(link_flits[node][port][vc]) / real'(cycles))};
    end
    line = {line, " | busy"};
    for (int vc = 0; vc < vc_limit; vc++) begin
      line = {line, $sformatf(" %.2f", real'(vc_busy[node][port][vc]) / real'(cycles))};
    end
    line = {line, $sformatf(" | loss %.3f", real'(loss_cycles[node][port]) / real'(cycles))};
    return line;
  endfunction

  function automatic void print_next_heads();
    $display(
        "monitor: heads on the link right after a tail, from its own input VC and from another, escape %0d and %0d, adaptive %0d and %0d, express %0d and %0d",
        next_heads_same[KindEscape], next_heads_other[KindEscape], next_heads_same[KindAdaptive],
        next_heads_other[KindAdaptive], next_heads_same[KindExpress],
        next_heads_other[KindExpress]);
  endfunction

  function automatic real hold_mean();
    return hold_count > 0 ? real'(hold_sum) / real'(hold_count) : 0.0;
  endfunction

  function automatic real hold_mean_at(int flits);
    return hold_count_at[flits] > 0 ? real'(hold_sum_at[flits]) / real'(hold_count_at[flits]) : 0.0;
  endfunction

  function automatic real fallback_share();
    return adaptive_ejected > 0 ? real'(fallen_ejected) / real'(adaptive_ejected) : 0.0;
  endfunction

  function automatic void report(real load);
    longint cycles = window_end - window_start;
    longint heads = head_hops[0] + head_hops[1] + head_hops[2];
    longint flits = flit_hops[0] + flit_hops[1] + flit_hops[2];
    longint fallbacks = 0;
    longint idle_link = 0;
    longint loss_link = 0;
    longint unmatched_link = 0;
    longint idle_eject = 0;
    longint loss_eject = 0;
    longint unmatched_eject = 0;
    longint output_cycles = 0;
    string line;
    int top_nodes[$];

    $display("monitor: load %.3f, window of %0d cycles", load, cycles);
    if (heads == 0) begin
      $display("monitor: no head crossed a router link in the window");
      return;
    end
    $display("monitor: heads on router links %0d: escape %.1f%%, adaptive %.1f%%, express %.1f%%",
             heads, 100.0 * head_hops[KindEscape] / heads, 100.0 * head_hops[KindAdaptive] / heads,
             100.0 * head_hops[KindExpress] / heads);
    $display("monitor: flits on router links %0d: escape %.1f%%, adaptive %.1f%%, express %.1f%%",
             flits, 100.0 * flit_hops[KindEscape] / flits, 100.0 * flit_hops[KindAdaptive] / flits,
             100.0 * flit_hops[KindExpress] / flits);

    // Fall-back by the router count along the path, the source router being 1
    foreach (fallback_at[i]) fallbacks += fallback_at[i];
    line = $sformatf(
        "monitor: %0d of %0d adaptive packets ejected fell back to escape (%.1f%%), at router",
        fallen_ejected,
        adaptive_ejected,
        adaptive_ejected > 0 ? 100.0 * fallen_ejected / adaptive_ejected : 0.0
    );
    for (int i = 1; i < MaxRouters; i++) begin
      if (fallback_at[i] > 0)
        line = {line, $sformatf(" %0d:%.1f%%", i, 100.0 * fallback_at[i] / fallbacks)};
    end
    $display("%s", line);
    for (int n = 0; n < node_limit; n++) begin
      if (fallback_node[n] > 0) top_nodes.push_back(n);
    end
    top_nodes.rsort(n) with (fallback_node[n]);
    line = "monitor: routers with most fall-backs:";
    for (int i = 0; i < top_nodes.size() && i < 8; i++) begin
      line = {
        line,
        $sformatf(
            " %s %.1f%%", node_name(top_nodes[i]), 100.0 * fallback_node[top_nodes[i]] / fallbacks
        )
      };
    end
    $display("%s", line);

    // Allocation loss over router links and ejection links
    for (int n = 0; n < node_limit; n++) begin
      if (!node_live(CFG, n)) continue;
      for (int p = 0; p < port_limit; p++) begin
        if (!present[n][p]) continue;
        if (leaves_mesh(n, p)) begin
          idle_eject += idle_cycles[n][p];
          loss_eject += loss_cycles[n][p];
          unmatched_eject += loss_unmatched[n][p];
        end else begin
          idle_link += idle_cycles[n][p];
          loss_link += loss_cycles[n][p];
          unmatched_link += loss_unmatched[n][p];
          output_cycles += cycles;
        end
      end
    end
    $display(
        "monitor: router links idle %.1f%% of cycles; idle with a usable front flit %.2f%%, of which the input port sent nothing %.2f%%",
        100.0 * idle_link / output_cycles, 100.0 * loss_link / output_cycles,
        100.0 * unmatched_link / output_cycles);
    $display(
        "monitor: ejection links idle with a usable front flit %0d cycles, the input port sending nothing in %0d",
        loss_eject, unmatched_eject);

    // Adaptive VC hold on router links
    if (hold_count > 0) begin
      longint seen = 0;
      int median = 0;
      int p99 = 0;
      for (int i = 0; i < HoldBins; i++) begin
        seen += hold_bins[i];
        if (median == 0 && seen * 2 >= hold_count) median = i;
        if (p99 == 0 && seen * 100 >= hold_count * 99) p99 = i;
      end
      $display(
          "monitor: adaptive VC holds on router links %0d: mean %.1f cycles from the head's grant until the VC is grantable again, %.1f of them after the tail's grant, median %0d, p99 %0d",
          hold_count, hold_mean(), real'(hold_after_tail_sum) / hold_count, median, p99);
      $display(
          "monitor: %.1f%% of the holds ended on the report with credits still out, %0d heads granted before the VC counted as free",
          100.0 * hold_by_report / hold_count, hold_early_grants);
      print_next_heads();
      line = "monitor: mean hold by packet length:";
      for (int i = 1; i <= MaxPacketFlits; i++) begin
        if (hold_count_at[i] > 0)
          line = {line, $sformatf(" %0d flits %.2f (%0d)", i, hold_mean_at(i), hold_count_at[i])};
      end
      $display("%s", line);
    end

    // Cut loads in flits per cycle per VC, share of cycles each VC was held
    // or owed credits, and allocation loss
    $display("monitor: cut links: total | VC 0 to 5 flits per cycle | VC busy share | loss share");
    for (int x = 0; x < int'(CFG.mesh_x); x++) begin
      int low = 3 * CFG.mesh_x + x;
      int high = 4 * CFG.mesh_x + x;
      if (CFG.mesh_y < 8 || !node_live(CFG, low) || !node_live(CFG, high)) continue;
      $display("%s", link_line($sformatf("rows 3/4 x=%0d north", x), low, PortNorth, cycles));
      $display("%s", link_line($sformatf("rows 3/4 x=%0d south", x), high, PortSouth, cycles));
    end
    for (int y = 0; y < int'(CFG.mesh_y); y++) begin
      int low = y * CFG.mesh_x + 3;
      int high = y * CFG.mesh_x + 4;
      if (CFG.mesh_x < 8 || !node_live(CFG, low) || !node_live(CFG, high)) continue;
      $display("%s", link_line($sformatf("columns 3/4 y=%0d east", y), low, PortEast, cycles));
      $display("%s", link_line($sformatf("columns 3/4 y=%0d west", y), high, PortWest, cycles));
    end
    report_busiest(cycles);
  endfunction

  // Print the busiest router links
  function automatic void report_busiest(longint cycles);
    int order[$];
    longint load[Nodes*NumPorts];
    for (int n = 0; n < node_limit; n++) begin
      for (int p = 0; p < port_limit; p++) begin
        load[n*NumPorts+p] = 0;
        if (!node_live(CFG, n) || !present[n][p] || leaves_mesh(n, p)) continue;
        for (int vc = 0; vc < vc_limit; vc++) load[n*NumPorts+p] += link_flits[n][p][vc];
        order.push_back(n * NumPorts + p);
      end
    end
    order.rsort(i) with (load[i]);
    $display("monitor: busiest router links:");
    for (int i = 0; i < order.size() && i < 6; i++) begin
      $display("%s", link_line($sformatf("%s %s", node_name(order[i] / NumPorts), port_name(
                                         order[i] % NumPorts)), order[i] / NumPorts,
                               order[i] % NumPorts, cycles));
    end
  endfunction

endmodule
