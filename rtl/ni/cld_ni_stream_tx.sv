// Stream transmit path and injection

module cld_ni_stream_tx
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned Flows = StreamFlows,
    localparam int unsigned FlowIndexWidth = $clog2(StreamFlows)
) (
    input logic      clk_i,
    input logic      rst_ni,
    input cld_node_t node_id_i,
    input cld_port_t port_i,

    // Words from the endpoint side
    // The error mark has no meaning on transmit.
    // verilator lint_off UNUSEDSIGNAL
    input  cld_stream_word_t word_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             valid_i,
    output logic             ready_o,
    input  logic             side_reset_i,

    // Settings
    input  logic                                                         drain_i,
    input  logic                                                         express_enable_i,
    input  logic          [                  7:0]                        bucket_rate_i,
    input  logic          [                  3:0]                        bucket_depth_i,
    input  cld_endpoint_t [            Flows-1:0]                        flow_dst_i,
    input  logic          [            Flows-1:0]                        flow_express_i,
    input  logic          [            Flows-1:0][StreamWindowWidth-1:0] flow_window_i,
    input  logic          [            Flows-1:0]                        flow_load_i,
    input  logic          [StreamWindowWidth-1:0]                        flow_load_window_i,
    output logic          [            Flows-1:0][   StreamSeqWidth-1:0] flow_seq_o,

    // Window credits returned by receivers
    input logic                                  return_valid_i,
    input cld_endpoint_t                         return_src_i,
    input logic          [StreamWindowWidth-1:0] return_count_i,

    // Credit packets of the receive side
    input  logic               credit_packet_valid_i,
    input  cld_stream_header_t credit_packet_i,
    output logic               credit_packet_taken_o,

    // Local link
    input  logic    [MaxNodes-1:0] dest_valid_i,
    output flit_t                  flit_o,
    // An interface ignores the allocation reports beside its credits.
    // verilator lint_off UNUSEDSIGNAL
    input  credit_t                link_credit_i,
    // verilator lint_on UNUSEDSIGNAL

    // Status
    output logic         frame_discard_o,
    output cld_unroute_t unroute_o,
    output logic         idle_o
);

  localparam int unsigned Buffers = 3;
  localparam int unsigned BufferIndexWidth = $clog2(Buffers);
  localparam int unsigned Ports = 2 ** PortWidth;
  localparam int unsigned WordIndexWidth = $clog2(WordsPerBlock);
  localparam int unsigned DataWidth = WordBytes * 8;
  localparam int unsigned Lanes = 3;
  localparam int unsigned LaneData = 0;
  localparam int unsigned LaneExpress = 1;
  localparam int unsigned LaneCredit = 2;
  localparam logic [CreditWidth-1:0] FullCredits = CreditWidth'(VcDepth);

  typedef logic [FlowIndexWidth-1:0] flow_t;
  typedef logic [BufferIndexWidth-1:0] buffer_t;
  typedef logic [WordIndexWidth-1:0] word_t;
  typedef logic [StreamWindowWidth-1:0] window_t;

  typedef struct packed {
    flow_t flow;
    word_t word_last;
    logic last_single;
    logic frame_first;
    logic frame_last;
    logic frame_abort;
  } packet_t;

  // Endpoints that exist: a live node's local port and its access points
  function automatic logic [MaxNodes-1:0][Ports-1:0] endpoint_table();
    logic [MaxNodes-1:0][Ports-1:0] table_value;
    logic [NumPorts-1:0]            region;
    table_value = '0;
    for (int n = 0; n < num_nodes(CFG); n++) begin
      if (node_live(CFG, n)) begin
        region = port_region(CFG, n);
        table_value[n][PortLocal] = 1'b1;
        for (int d = 0; d < NumDirs; d++) begin
          table_value[n][d] = region[d];
        end
      end
    end
    return table_value;
  endfunction

  localparam logic [MaxNodes-1:0][Ports-1:0] EndpointTable = endpoint_table();

  // Destination check
  logic                                                                in_take;
  logic                                                                lookup_hit;
  flow_t                                                               lookup_flow;
  logic                                                                route_ok;
  logic                                                                frame_open_q;
  logic                                                                frame_bad_q;
  flow_t                                                               frame_flow_q;
  logic                                                                word_bad;
  flow_t                                                               word_flow;
  cld_unroute_t                                                        unroute_q;
  logic                                                                discard_q;

  // Packet buffers
  logic               [Buffers-1:0]                                    buf_full_q;
  packet_t            [Buffers-1:0]                                    buf_packet_q;
  logic               [Buffers-1:0][ WordsPerBlock-1:0][DataWidth-1:0] buf_data_q;
  logic               [Buffers-1:0][ WordsPerBlock-1:0][WordBytes-1:0] buf_keep_q;
  logic               [Buffers-1:0][       Buffers-1:0]                buf_older_q;
  logic               [Buffers-1:0]                                    buf_full_next;
  buffer_t                                                             fill_q;
  buffer_t                                                             fill_free;
  logic                                                                buf_close;
  logic                                                                buf_release;
  word_t                                                               fill_word_q;
  logic                                                                fill_first_q;
  logic                                                                fill_first;
  logic                                                                fill_write;
  logic                                                                fill_close;
  logic                                                                cut_close;
  logic                                                                abort_pending_q;
  flow_t                                                               abort_flow_q;
  logic                                                                abort_queue;

  // Flow contexts
  window_t            [  Flows-1:0]                                    flow_credits_q;
  logic               [  Flows-1:0][StreamSeqWidth-1:0]                flow_seq_q;
  logic                                                                return_hit;
  flow_t                                                               return_flow;

  // Injection
  buffer_t                                                             send_buf_q;
  buffer_t                                                             send_buf;
  buffer_t                                                             pick_buf;
  logic               [Buffers-1:0]                                    buf_can;
  logic               [Buffers-1:0]                                    buf_behind;
  logic               [Buffers-1:0]                                    buf_ready;
  logic               [Buffers-1:0]                                    buf_first;
  packet_t                                                             head_packet;
  logic                                                                active_q;
  logic               [  Flows-1:0]                                    flow_sending_q;
  logic                                                                active_express_q;
  word_t                                                               send_word_q;
  logic                                                                start_express;
  logic                                                                start_can;
  logic                                                                word_can;
  logic                                                                data_express;
  logic                                                                data_can;
  logic                                                                data_tail;
  logic                                                                start;
  cld_stream_header_t                                                  header;
  logic               [  Lanes-1:0][   CreditWidth-1:0]                vc_credits_q;
  cld_vc_t            [  Lanes-1:0]                                    lane_vc;
  logic               [  Lanes-1:0]                                    lane_return;
  logic               [  Lanes-1:0]                                    lane_send;
  logic                                                                bucket_ready;
  logic                                                                send_data;
  logic                                                                send_credit;
  flit_t                                                               flit_q;

  assign lane_vc[LaneData] = VcReqAdaptive;
  assign lane_vc[LaneExpress] = VcReqExpress;
  assign lane_vc[LaneCredit] = VcRspAdaptive;

  // Find the frame's context
  always_comb begin
    lookup_hit  = 1'b0;
    lookup_flow = '0;
    for (int f = Flows - 1; f >= 0; f--) begin
      if (flow_window_i[f] != '0 && flow_dst_i[f] == word_i.peer) begin
        lookup_hit  = 1'b1;
        lookup_flow = flow_t'(f);
      end
    end
  end

  // Check the destination
  assign route_ok = EndpointTable[word_i.peer.node][word_i.peer.port] &&
      dest_valid_i[word_i.peer.node];
  assign word_bad = frame_open_q ? frame_bad_q : !(route_ok && lookup_hit);
  assign word_flow = frame_open_q ? frame_flow_q : lookup_flow;

  // Take one word
  // Ready depends on flops only, so a discarded word also waits for a free buffer. A new frame
  // waits at the port while DRAIN is set, so that it is checked against the flows software
  // sets up before clearing DRAIN, for example after a network reset.
  assign ready_o = !side_reset_i && !abort_pending_q && !buf_full_q[fill_q] &&
      (frame_open_q || !drain_i);
  assign in_take = valid_i && ready_o;
  assign fill_write = in_take && !word_bad;
  assign fill_close = fill_write && (word_i.last || fill_word_q == word_t'(WordsPerBlock - 1));

  // Mark a packet that starts its frame
  assign fill_first = (fill_word_q == '0) ? !frame_open_q : fill_first_q;

  // Cut an open frame on endpoint reset
  assign cut_close = side_reset_i && frame_open_q && !frame_bad_q && (fill_word_q != '0);
  assign abort_queue = abort_pending_q && !buf_full_q[fill_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
      frame_bad_q <= 1'b0;
      frame_flow_q <= '0;
      abort_pending_q <= 1'b0;
      abort_flow_q <= '0;
    end else begin
      if (in_take) begin
        if (!frame_open_q) begin
          frame_bad_q  <= word_bad;
          frame_flow_q <= lookup_flow;
        end
        frame_open_q <= !word_i.last;
      end
      if (abort_queue) begin
        abort_pending_q <= 1'b0;
      end
      if (side_reset_i && frame_open_q) begin
        frame_open_q <= 1'b0;
        if (!frame_bad_q) begin
          abort_pending_q <= 1'b1;
          abort_flow_q <= frame_flow_q;
        end
      end
    end
  end

  // Report a discarded frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unroute_q <= '0;
      discard_q <= 1'b0;
    end else begin
      unroute_q <= '0;
      discard_q <= 1'b0;
      if (in_take && !frame_open_q && word_bad) begin
        unroute_q <= '{valid: 1'b1, node: node_id_i, dst: word_i.peer};
        discard_q <= 1'b1;
      end
    end
  end

  assign unroute_o = unroute_q;
  assign frame_discard_o = discard_q;

  // Find the next free buffer
  // The fill pointer rests on a full buffer only while every buffer is full.
  assign buf_close = fill_close || cut_close || abort_queue;
  assign buf_release = (lane_send[LaneData] || lane_send[LaneExpress]) && data_tail;

  always_comb begin
    buf_full_next = buf_full_q;
    if (buf_close) begin
      buf_full_next[fill_q] = 1'b1;
    end
    if (buf_release) begin
      buf_full_next[send_buf] = 1'b0;
    end
    fill_free = fill_q;
    for (int b = Buffers - 1; b >= 0; b--) begin
      if (buf_full_next[fill_q] && !buf_full_next[b]) begin
        fill_free = buffer_t'(b);
      end
    end
  end

  // Fill the packet buffers
  always_ff @(posedge clk_i) begin
    if (fill_write) begin
      buf_data_q[fill_q][fill_word_q] <= word_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_full_q <= '0;
      buf_packet_q <= '0;
      buf_keep_q <= '0;
      buf_older_q <= '0;
      fill_q <= '0;
      fill_word_q <= '0;
      fill_first_q <= 1'b0;
    end else begin
      if (fill_write) begin
        buf_keep_q[fill_q][fill_word_q] <= word_i.keep;
        fill_word_q <= fill_word_q + 1'b1;
        fill_first_q <= fill_first;
      end
      if (fill_close || cut_close) begin
        buf_full_q[fill_q] <= 1'b1;
        buf_packet_q[fill_q] <= '{
            flow : word_flow,
            word_last: cut_close ? fill_word_q - 1'b1 : fill_word_q,
            last_single: fill_close && word_i.last && word_i.single,
            frame_first: fill_first,
            frame_last: fill_close && word_i.last,
            frame_abort: 1'b0
        };
        fill_word_q <= '0;
      end else if (abort_queue) begin
        buf_full_q[fill_q] <= 1'b1;
        buf_packet_q[fill_q] <= '{
            flow : abort_flow_q,
            word_last: '0,
            last_single: 1'b0,
            frame_first: 1'b0,
            frame_last: 1'b1,
            frame_abort: 1'b1
        };
        buf_keep_q[fill_q] <= '0;
      end
      if (buf_release) begin
        buf_full_q[send_buf] <= 1'b0;
      end
      fill_q <= fill_free;

      // Rank the closed buffer behind every other
      if (buf_close) begin
        for (int b = 0; b < Buffers; b++) begin
          buf_older_q[b][fill_q] <= (buffer_t'(b) != fill_q);
          buf_older_q[fill_q][b] <= 1'b0;
        end
      end
    end
  end

  // Match returned credits to a context
  always_comb begin
    return_hit  = 1'b0;
    return_flow = '0;
    for (int f = Flows - 1; f >= 0; f--) begin
      if (flow_window_i[f] != '0 && flow_dst_i[f] == return_src_i) begin
        return_hit  = 1'b1;
        return_flow = flow_t'(f);
      end
    end
  end

  // Find the buffers that may start
  // A frame already on its way is finished while draining, because its receiver holds its
  // port for it and would otherwise never return the credits of other flows.
  for (genvar b = 0; b < Buffers; b++) begin : gen_buf_can
    assign buf_can[b] = buf_full_q[b] && (!drain_i || !buf_packet_q[b].frame_first) &&
        (flow_credits_q[buf_packet_q[b].flow] != '0);
  end

  // Hold each buffer behind an older one of its own flow
  always_comb begin
    buf_behind = '0;
    for (int b = 0; b < Buffers; b++) begin
      for (int o = 0; o < Buffers; o++) begin
        if (o != b && buf_full_q[o] && buf_older_q[o][b] &&
            buf_packet_q[o].flow == buf_packet_q[b].flow) begin
          buf_behind[b] = 1'b1;
        end
      end
    end
  end

  assign buf_ready = buf_can & ~buf_behind;

  // Start the oldest buffer that may go
  // A buffer whose flow has no window credit is passed by younger buffers of other flows.
  always_comb begin
    buf_first = buf_ready;
    for (int b = 0; b < Buffers; b++) begin
      for (int o = 0; o < Buffers; o++) begin
        if (o != b && buf_ready[o] && buf_older_q[o][b]) begin
          buf_first[b] = 1'b0;
        end
      end
    end
    pick_buf = buffer_t'(onehot_index(64'(buf_first)));
  end

  assign send_buf = active_q ? send_buf_q : pick_buf;

  // Pick the next flit
  assign head_packet = buf_packet_q[send_buf];
  assign start_express = flow_express_i[head_packet.flow] && express_enable_i;
  assign start_can = !active_q && buf_ready[send_buf];
  assign word_can = active_q;
  assign data_express = active_q ? active_express_q : start_express;
  assign data_can = (start_can || word_can) &&
      (vc_credits_q[data_express ? LaneExpress : LaneData] != '0) &&
      (!data_express || bucket_ready);
  assign data_tail = active_q ? (send_word_q == head_packet.word_last) : head_packet.frame_abort;

  // Express data first, then credit packets, then best effort
  assign send_credit = credit_packet_valid_i && (vc_credits_q[LaneCredit] != '0) &&
      !(data_can && data_express);
  assign send_data = data_can && !send_credit;
  assign start = send_data && !active_q;

  assign lane_send[LaneData] = send_data && !data_express;
  assign lane_send[LaneExpress] = send_data && data_express;
  assign lane_send[LaneCredit] = send_credit;
  assign credit_packet_taken_o = send_credit;

  // Build the data header
  always_comb begin
    header = '0;
    header.keep = buf_keep_q[send_buf];
    header.word_last = head_packet.word_last;
    header.last_single = head_packet.last_single;
    header.frame_last = head_packet.frame_last;
    header.frame_abort = head_packet.frame_abort;
    header.seq = flow_seq_q[head_packet.flow];
    header.express = start_express;
    header.pkt_type = PktStreamData;
    header.src = '{port: port_i, node: node_id_i};
    header.dst = flow_dst_i[head_packet.flow];
  end

  // Step through each packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_buf_q <= '0;
      active_q <= 1'b0;
      active_express_q <= 1'b0;
      send_word_q <= '0;
    end else if (send_data) begin
      if (data_tail) begin
        active_q <= 1'b0;
      end else if (!active_q) begin
        active_q <= 1'b1;
        send_buf_q <= send_buf;
        active_express_q <= start_express;
        send_word_q <= '0;
      end else begin
        send_word_q <= send_word_q + 1'b1;
      end
    end
  end

  // Track frames on their way per flow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flow_sending_q <= '0;
    end else if (start) begin
      flow_sending_q[head_packet.flow] <= !head_packet.frame_last;
    end
  end

  // Count window credits and sequence numbers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flow_credits_q <= '0;
      flow_seq_q <= '0;
    end else begin
      for (int f = 0; f < Flows; f++) begin
        if (flow_load_i[f]) begin
          flow_credits_q[f] <= flow_load_window_i;
          flow_seq_q[f] <= '0;
        end else begin
          flow_credits_q[f] <= flow_credits_q[f]
              - window_t'(start && head_packet.flow == flow_t'(f))
              + ((return_valid_i && return_hit && return_flow == flow_t'(f)) ? return_count_i : '0);
          if (start && head_packet.flow == flow_t'(f)) begin
            flow_seq_q[f] <= flow_seq_q[f] + 1'b1;
          end
        end
      end
    end
  end

  assign flow_seq_o = flow_seq_q;

  // Regulate express flits
  cld_ni_net_bucket u_bucket (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rate_i (bucket_rate_i),
      .depth_i(bucket_depth_i),
      .spend_i(lane_send[LaneExpress]),
      .ready_o(bucket_ready)
  );

  // Count link credits per VC
  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    assign lane_return[l] = link_credit_i.valid && link_credit_i.vc == lane_vc[l];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        vc_credits_q[l] <= FullCredits;
      end else if (lane_return[l] && !lane_send[l]) begin
        vc_credits_q[l] <= vc_credits_q[l] + 1'b1;
      end else if (!lane_return[l] && lane_send[l]) begin
        vc_credits_q[l] <= vc_credits_q[l] - 1'b1;
      end
    end
  end

  // Drive the link
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q <= '0;
    end else begin
      flit_q <= '0;
      if (send_credit) begin
        flit_q.valid <= 1'b1;
        flit_q.vc <= lane_vc[LaneCredit];
        flit_q.head <= 1'b1;
        flit_q.tail <= 1'b1;
        flit_q.payload <= FlitWidth'(credit_packet_i);
      end else if (send_data) begin
        flit_q.valid <= 1'b1;
        flit_q.vc <= data_express ? lane_vc[LaneExpress] : lane_vc[LaneData];
        flit_q.head <= !active_q;
        flit_q.tail <= data_tail;
        flit_q.payload <= active_q ? buf_data_q[send_buf][send_word_q] : FlitWidth'(header);
      end
    end
  end

  assign flit_o = flit_q;

  // Report idle once every packet sent has its credit back
  always_comb begin
    idle_o = !active_q && (flow_sending_q == '0) && !flit_q.valid;
    for (int f = 0; f < Flows; f++) begin
      if (flow_credits_q[f] != flow_window_i[f]) begin
        idle_o = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  for (genvar f = 0; f < Flows; f++) begin : gen_flow_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) flow_credits_q[f] <= flow_window_i[f])
    else $error("cld_ni_stream_tx: window credits above the window");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     return_valid_i && return_hit && return_flow == flow_t'(f) && !flow_load_i[f]
                     |-> 32'(flow_credits_q[f]) + 32'(return_count_i) <= 32'(flow_window_i[f]))
    else $error("cld_ni_stream_tx: credits returned that were never taken");
  end

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) vc_credits_q[l] <= FullCredits)
    else $error("cld_ni_stream_tx: link credits above buffer depth");

    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_send[l] |-> vc_credits_q[l] != '0)
    else $error("cld_ni_stream_tx: flit sent without a link credit");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_send))
  else $error("cld_ni_stream_tx: two flits in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start |-> !drain_i || flow_sending_q[head_packet.flow])
  else $error("cld_ni_stream_tx: new frame started while draining");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start |-> head_packet.frame_first == !flow_sending_q[head_packet.flow])
  else $error("cld_ni_stream_tx: packet sent out of order within its flow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   buf_full_q[fill_q] |-> (&buf_full_q) && fill_word_q == '0)
  else $error("cld_ni_stream_tx: fill pointer on a full buffer while another is free");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill_q) < Buffers)
  else $error("cld_ni_stream_tx: fill pointer past the last buffer");

  for (genvar a = 0; a < Buffers; a++) begin : gen_age_checks
    for (genvar b = a + 1; b < Buffers; b++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       buf_full_q[a] && buf_full_q[b] |-> buf_older_q[a][b] != buf_older_q[b][a])
      else $error("cld_ni_stream_tx: two full buffers without an age order");
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(buf_first))
  else $error("cld_ni_stream_tx: two buffers ranked oldest");

  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !buf_behind[send_buf])
  else $error("cld_ni_stream_tx: packet started ahead of an older one of its flow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && !ready_o && !side_reset_i |=> side_reset_i || valid_i && $stable(
      word_i
  ))
  else $error("cld_ni_stream_tx: transmit word changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_take && !frame_open_q |-> !drain_i)
  else $error("cld_ni_stream_tx: frame accepted while draining");

  assert property (@(posedge clk_i) disable iff (!rst_ni) side_reset_i |-> !ready_o)
  else $error("cld_ni_stream_tx: word accepted while the endpoint side is in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (fill_close || cut_close || abort_queue) |-> !buf_full_q[fill_q])
  else $error("cld_ni_stream_tx: packet buffer overwritten");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   link_credit_i.valid |-> link_credit_i.vc inside {VcReqAdaptive, VcReqExpress,
                                                                    VcRspAdaptive})
  else $error("cld_ni_stream_tx: link credit on a VC the endpoint never uses");
`endif

endmodule
