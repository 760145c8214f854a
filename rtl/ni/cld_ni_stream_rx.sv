// Stream ejection and receive contexts

module cld_ni_stream_rx
  import cld_pkg::*;
#(
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned Flows = StreamFlows,
    localparam int unsigned FlowIndexWidth = $clog2(StreamFlows),
    localparam int unsigned SlotWidth = $clog2(StreamSlots)
) (
    input logic      clk_i,
    input logic      rst_ni,
    input cld_node_t node_id_i,
    input cld_port_t port_i,

    // Local link
    input  flit_t   flit_i,
    output credit_t credit_o,

    // Words to the endpoint side
    output cld_stream_word_t word_o,
    output logic             valid_o,
    input  logic             ready_i,
    input  logic             side_reset_i,

    // Receive contexts
    input  cld_endpoint_t [         Flows-1:0]                        flow_src_i,
    input  logic          [         Flows-1:0]                        flow_enable_i,
    input  logic          [         Flows-1:0][        SlotWidth-1:0] flow_base_i,
    input  logic          [         Flows-1:0][StreamWindowWidth-1:0] flow_size_i,
    input  logic          [         Flows-1:0]                        flow_load_i,
    input  logic          [StreamSeqWidth-1:0]                        flow_expected_i,
    output logic          [         Flows-1:0][   StreamSeqWidth-1:0] flow_expected_o,

    // Window credits for the transmit side
    output logic                                  return_valid_o,
    output cld_endpoint_t                         return_src_o,
    output logic          [StreamWindowWidth-1:0] return_count_o,

    // Credit packets to inject
    output logic               credit_packet_valid_o,
    output cld_stream_header_t credit_packet_o,
    input  logic               credit_packet_taken_i,

    // Status
    output logic packet_discard_o,
    output logic idle_o
);

  localparam int unsigned Slots = StreamSlots;
  localparam int unsigned ReqVcs = 3;
  localparam int unsigned WordIndexWidth = $clog2(WordsPerBlock);
  localparam int unsigned DataWidth = WordBytes * 8;
  localparam int unsigned StreamHeaderWidth = $bits(cld_stream_header_t);

  typedef logic [FlowIndexWidth-1:0] flow_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [WordIndexWidth-1:0] word_t;
  typedef logic [StreamWindowWidth-1:0] window_t;
  typedef logic [StreamSeqWidth-1:0] seq_t;

  // Ejection
  credit_t                                                           credit_q;
  // Route sideband, the destination and the express mark are not needed here.
  // verilator lint_off UNUSEDSIGNAL
  flit_t                                                             flit_q;
  cld_stream_header_t                                                header;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                              response;
  logic               [       1:0]                                   vc_index;
  logic                                                              data_head;
  logic                                                              data_body;

  // Context match
  logic                                                              match_hit;
  flow_t                                                             match_flow;
  seq_t                                                              distance;
  logic                                                              in_window;
  slot_t                                                             match_mask;
  slot_t                                                             match_slot;
  logic                                                              accept;
  logic                                                              discard_q;

  // Per-VC packet state
  logic               [ReqVcs-1:0]                                   vc_active_q;
  logic               [ReqVcs-1:0]                                   vc_accept_q;
  slot_t              [ReqVcs-1:0]                                   vc_slot_q;
  word_t              [ReqVcs-1:0]                                   vc_word_q;
  logic                                                              write_valid;
  slot_t                                                             write_slot;
  word_t                                                             write_word;

  // Slots
  logic               [ Slots-1:0]                                   slot_valid_q;
  logic               [ Slots-1:0][WordsPerBlock-1:0][WordBytes-1:0] slot_keep_q;
  word_t              [ Slots-1:0]                                   slot_word_last_q;
  logic               [ Slots-1:0]                                   slot_last_single_q;
  logic               [ Slots-1:0]                                   slot_frame_last_q;
  logic               [ Slots-1:0]                                   slot_abort_q;

  // Flows
  seq_t               [ Flows-1:0]                                   expected_q;
  slot_t              [ Flows-1:0]                                   head_slot;
  logic               [ Flows-1:0]                                   head_ready;
  logic               [ Flows-1:0]                                   skip_q;
  logic                                                              lock_valid_q;
  flow_t                                                             lock_flow_q;
  logic               [ Flows-1:0]                                   candidate;
  logic               [ Flows-1:0]                                   grant;
  flow_t                                                             load_flow;
  slot_t                                                             load_slot;
  logic                                                              load_drop;
  logic                                                              load_allowed;
  logic                                                              load;
  logic                                                              finish;
  flow_t                                                             finish_flow;

  // Credits owed
  window_t            [ Flows-1:0]                                   owed_q;
  logic               [ Flows-1:0]                                   owed_any;
  logic               [ Flows-1:0]                                   owed_grant;
  flow_t                                                             owed_flow;
  logic                                                              stage;
  logic                                                              staged_q;
  cld_stream_header_t                                                credit_header_q;

  // Register the flit and return its credit
  // The receive buffer takes a flit every cycle, so the credit goes back at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q   <= '0;
      credit_q <= '0;
    end else begin
      flit_q   <= flit_i;
      credit_q <= '0;
      if (flit_i.valid) begin
        credit_q.valid <= 1'b1;
        credit_q.vc <= flit_i.vc;
      end
    end
  end

  assign credit_o = credit_q;

  // Decode the flit
  assign header = cld_stream_header_t'(flit_q.payload[StreamHeaderWidth-1:0]);
  assign response = flit_q.vc >= VcRspEscape;
  assign vc_index = flit_q.vc[1:0];
  assign data_head = flit_q.valid && flit_q.head && !response && header.pkt_type == PktStreamData;
  assign data_body = flit_q.valid && !flit_q.head && !response;

  // Pass window credits on
  assign return_valid_o = flit_q.valid && flit_q.head && response &&
      header.pkt_type == PktStreamCredit;
  assign return_src_o = header.src;
  assign return_count_o = header.credits;

  // Match the source and check the window
  always_comb begin
    match_hit  = 1'b0;
    match_flow = '0;
    for (int f = Flows - 1; f >= 0; f--) begin
      if (flow_enable_i[f] && flow_src_i[f] == header.src) begin
        match_hit  = 1'b1;
        match_flow = flow_t'(f);
      end
    end
  end

  assign distance = header.seq - expected_q[match_flow];
  assign in_window = distance < StreamSeqWidth'(flow_size_i[match_flow]);
  // The mask of a 64-slot window wraps to all ones.
  assign match_mask = flow_size_i[match_flow][SlotWidth-1:0] - 1'b1;
  assign match_slot = flow_base_i[match_flow] + (header.seq[SlotWidth-1:0] & match_mask);
  assign accept = data_head && match_hit && in_window;

  // Report a discarded packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
    end else begin
      discard_q <= data_head && !accept;
    end
  end

  assign packet_discard_o = discard_q;

  // Track packets per request VC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc_active_q <= '0;
      vc_accept_q <= '0;
      vc_slot_q   <= '0;
      vc_word_q   <= '0;
    end else begin
      if (data_head && !flit_q.tail) begin
        vc_active_q[vc_index] <= 1'b1;
        vc_accept_q[vc_index] <= accept;
        vc_slot_q[vc_index]   <= match_slot;
        vc_word_q[vc_index]   <= '0;
      end else if (data_body) begin
        vc_active_q[vc_index] <= !flit_q.tail;
        vc_word_q[vc_index]   <= vc_word_q[vc_index] + 1'b1;
      end
    end
  end

  assign write_valid = data_body && vc_accept_q[vc_index];
  assign write_slot  = vc_slot_q[vc_index];
  assign write_word  = vc_word_q[vc_index];

  // Keep slot fields in flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_keep_q <= '0;
      slot_word_last_q <= '0;
      slot_last_single_q <= '0;
      slot_frame_last_q <= '0;
      slot_abort_q <= '0;
    end else begin
      if (accept) begin
        slot_keep_q[match_slot] <= header.keep;
        slot_word_last_q[match_slot] <= header.word_last;
        slot_last_single_q[match_slot] <= header.last_single && !header.frame_abort;
        slot_frame_last_q[match_slot] <= header.frame_last || header.frame_abort;
        slot_abort_q[match_slot] <= header.frame_abort;
        if (flit_q.tail) begin
          slot_valid_q[match_slot] <= 1'b1;
        end
      end
      if (write_valid && flit_q.tail) begin
        slot_valid_q[write_slot] <= 1'b1;
      end
      if (load) begin
        slot_valid_q[load_slot] <= 1'b0;
      end
    end
  end

  // Find each flow's next packet
  for (genvar f = 0; f < Flows; f++) begin : gen_head
    slot_t mask;

    assign mask = flow_size_i[f][SlotWidth-1:0] - 1'b1;
    assign head_slot[f] = flow_base_i[f] + (expected_q[f][SlotWidth-1:0] & mask);
    assign head_ready[f] = flow_enable_i[f] && (flow_size_i[f] != '0) && slot_valid_q[head_slot[f]];

    // A frame in progress keeps the receive port, except for packets that are only dropped
    assign candidate[f] = head_ready[f] &&
        (!lock_valid_q || lock_flow_q == flow_t'(f) || skip_q[f] || side_reset_i);
  end

  cld_arb_prio_age #(
      .N(Flows),
      .LEVELS(2)
  ) u_flow_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(candidate),
      .level_i('0),
      .gnt_o(grant),
      .update_i(load)
  );

  always_comb begin
    load_flow = '0;
    for (int f = 0; f < Flows; f++) begin
      load_flow = load_flow | (grant[f] ? flow_t'(f) : '0);
    end
  end

  assign load_slot = head_slot[load_flow];
  assign load_drop = side_reset_i || skip_q[load_flow];
  assign load = load_allowed && (candidate != '0);

  // Advance flows, frame lock and skipping
  // An endpoint reset drops every waiting packet, and each flow whose frame it cut keeps
  // dropping through that frame's last packet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      skip_q <= '0;
      lock_valid_q <= 1'b0;
      lock_flow_q <= '0;
    end else begin
      if (side_reset_i) begin
        lock_valid_q <= 1'b0;
        if (lock_valid_q) begin
          skip_q[lock_flow_q] <= 1'b1;
        end
      end
      if (load) begin
        expected_q[load_flow] <= expected_q[load_flow] + 1'b1;
        if (load_drop) begin
          skip_q[load_flow] <= !slot_frame_last_q[load_slot];
        end else begin
          lock_valid_q <= !slot_frame_last_q[load_slot];
          lock_flow_q  <= load_flow;
        end
      end
      for (int f = 0; f < Flows; f++) begin
        if (flow_load_i[f]) begin
          expected_q[f] <= flow_expected_i;
          skip_q[f] <= 1'b0;
        end
      end
    end
  end

  assign flow_expected_o = expected_q;

  // Read packets out in order
  cld_ni_stream_rx_read u_read (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .side_reset_i      (side_reset_i),
      .load_i            (load),
      .load_flow_i       (load_flow),
      .load_slot_i       (load_slot),
      .load_word_last_i  (slot_word_last_q[load_slot]),
      .load_keep_i       (slot_keep_q[load_slot]),
      .load_last_single_i(slot_last_single_q[load_slot]),
      .load_frame_last_i (slot_frame_last_q[load_slot]),
      .load_abort_i      (slot_abort_q[load_slot]),
      .load_drop_i       (load_drop),
      .load_peer_i       (flow_src_i[load_flow]),
      .load_allowed_o    (load_allowed),
      .write_valid_i     (write_valid),
      .write_slot_i      (write_slot),
      .write_word_i      (write_word),
      .write_data_i      (flit_q.payload[DataWidth-1:0]),
      .finish_o          (finish),
      .finish_flow_o     (finish_flow),
      .word_o            (word_o),
      .valid_o           (valid_o),
      .ready_i           (ready_i)
  );

  // Pick a flow that is owed credits
  for (genvar f = 0; f < Flows; f++) begin : gen_owed
    assign owed_any[f] = owed_q[f] != '0;
  end

  cld_arb_prio_age #(
      .N(Flows),
      .LEVELS(2)
  ) u_owed_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(owed_any),
      .level_i('0),
      .gnt_o(owed_grant),
      .update_i(stage)
  );

  always_comb begin
    owed_flow = '0;
    for (int f = 0; f < Flows; f++) begin
      owed_flow = owed_flow | (owed_grant[f] ? flow_t'(f) : '0);
    end
  end

  assign stage = (!staged_q || credit_packet_taken_i) && (owed_any != '0);

  // Count credits owed and batch them into one packet per flow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      staged_q <= 1'b0;
      credit_header_q <= '0;
    end else begin
      for (int f = 0; f < Flows; f++) begin
        owed_q[f] <= ((stage && owed_flow == flow_t'(f)) ? '0 : owed_q[f]) +
            window_t'(finish && finish_flow == flow_t'(f));
      end
      if (stage) begin
        staged_q <= 1'b1;
        credit_header_q <= '0;
        credit_header_q.credits <= owed_q[owed_flow];
        credit_header_q.pkt_type <= PktStreamCredit;
        credit_header_q.src <= '{port: port_i, node: node_id_i};
        credit_header_q.dst <= flow_src_i[owed_flow];
      end else if (credit_packet_taken_i) begin
        staged_q <= 1'b0;
      end
    end
  end

  assign credit_packet_valid_o = staged_q;
  assign credit_packet_o = credit_header_q;
  assign idle_o = !staged_q && (owed_any == '0);

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !slot_valid_q[match_slot])
  else $error("cld_ni_stream_rx: packet landed on a full slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept |-> 32'(flow_base_i[match_flow]) + 32'(flow_size_i[match_flow]) <= Slots)
  else $error("cld_ni_stream_rx: window past the last slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_head |-> !vc_active_q[vc_index] && vc_index != 2'd3)
  else $error("cld_ni_stream_rx: head inside a packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_body |-> vc_active_q[vc_index] &&
                   (!vc_accept_q[vc_index] || (flit_q.tail ==
                    (vc_word_q[vc_index] == slot_word_last_q[vc_slot_q[vc_index]]))))
  else $error("cld_ni_stream_rx: data flit outside its packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flit_q.valid && flit_q.head && response |->
                   flit_q.tail && header.pkt_type == PktStreamCredit)
  else $error("cld_ni_stream_rx: response-class packet that is not a credit packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flit_q.valid && flit_q.head && !response |-> header.pkt_type == PktStreamData)
  else $error("cld_ni_stream_rx: request-class packet that is not stream data");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_head && flit_q.tail |-> header.frame_abort)
  else $error("cld_ni_stream_rx: data packet without data");

  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> slot_valid_q[load_slot])
  else $error("cld_ni_stream_rx: empty slot read");

  for (genvar f = 0; f < Flows; f++) begin : gen_flow_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(owed_q[f]) <= StreamMaxWindow)
    else $error("cld_ni_stream_rx: more credits owed than a window holds");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !side_reset_i)
  else $error("cld_ni_stream_rx: word offered to an endpoint side in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credit_packet_valid_o && !credit_packet_taken_i |=>
                   credit_packet_valid_o && $stable(
      credit_packet_o
  ))
  else $error("cld_ni_stream_rx: credit packet changed before it was sent");
`endif

endmodule
