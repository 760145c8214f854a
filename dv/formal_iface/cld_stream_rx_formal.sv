// Stream receiver proof harness

module cld_stream_rx_formal
  import cld_pkg::*;
#(
    parameter bit ORDER_CHECKS  = 1'b1,
    parameter bit WINDOW_CHECKS = 1'b1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Receive contexts, sampled during reset
    input logic          [1:0]      cfg_enable_i,
    input cld_endpoint_t [1:0]      cfg_src_i,
    input logic          [1:0][1:0] cfg_base_i,
    input logic          [1:0][1:0] cfg_size_i,
    input logic          [1:0][1:0] cfg_tx_window_i,
    input cld_endpoint_t            cfg_stray_i,

    // Free choices of the network
    input logic       net_valid_i,
    input logic [2:0] net_vc_i,
    input logic       net_stray_i,
    input logic       net_flow_i,
    input logic [1:0] net_pick_i,
    input logic [1:0] net_word_last_i,
    input logic       net_frame_last_i,
    input logic       net_last_single_i,
    input logic       net_abort_i,
    input logic [6:0] net_credits_i,

    // Free choices of the endpoint side and the injector
    input logic ready_i,
    input logic credit_taken_i
);

  localparam int unsigned Flows = 2;
  localparam int unsigned Slots = 4;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned ReqVcs = 3;
  localparam int unsigned TagWidth = 8;
  localparam int unsigned LinkCountWidth = $clog2(VcDepth + 1);
  localparam cld_endpoint_t Own = '{port: PortLocal, node: cld_node_t'(4)};

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [StreamSeqWidth-1:0] seq_t;
  typedef logic [StreamWindowWidth-1:0] window_t;
  typedef logic [1:0] word_t;
  typedef logic [LinkCountWidth-1:0] link_count_t;

  // Data tag of a word; never zero and never the stale value of the RAM stand-in
  function automatic logic [TagWidth-1:0] tag_of(logic stray, logic flow, seq_t seq, word_t word);
    return {!stray, stray, flow, seq[2:0], word};
  endfunction

  // Keep field of a word, different for every word of a window
  // Only the low byte varies, so the proof carries no more keep bits than it needs.
  function automatic logic [WordBytes-1:0] keep_of(logic flow, seq_t seq, word_t word);
    return WordBytes'({word, seq[2:0], flow, 2'b01});
  endfunction

  // Window of a size code, 1, 2 or 4 slots
  function automatic window_t window_of(logic [1:0] code);
    return window_t'(1) << code;
  endfunction

  // Receive contexts
  logic               [ Flows-1:0]                     enable_q;
  cld_endpoint_t      [ Flows-1:0]                     src_q;
  slot_t              [ Flows-1:0]                     base_q;
  logic               [ Flows-1:0][               1:0] size_q;
  logic               [ Flows-1:0][               1:0] tx_window_q;
  cld_endpoint_t                                       stray_q;
  window_t            [ Flows-1:0]                     size;
  window_t            [ Flows-1:0]                     tx_window;
  logic                                                cfg_legal;
  logic               [ Flows-1:0]                     loaded_q;
  logic               [ Flows-1:0]                     load_window;
  logic               [ Flows-1:0]                     rx_enable;
  slot_t              [ Flows-1:0]                     rx_base;
  window_t            [ Flows-1:0]                     rx_size;
  slot_t                                               load_base;
  window_t                                             load_size;

  // Senders
  seq_t               [ Flows-1:0]                     credited_q;
  logic               [ Flows-1:0][         Slots-1:0] sent_q;
  logic               [ Flows-1:0][         Slots-1:0] arrived_q;
  logic               [ Flows-1:0][         Slots-1:0] pending_q;
  word_t              [ Flows-1:0][         Slots-1:0] word_last_q;
  logic               [ Flows-1:0][         Slots-1:0] frame_last_q;
  logic               [ Flows-1:0][         Slots-1:0] last_single_q;
  logic               [ Flows-1:0][         Slots-1:0] abort_q;
  logic               [       2:0]                     stray_owed_q;

  // Packets open on the request VCs
  logic               [ReqVcs-1:0]                     vc_open_q;
  logic               [ReqVcs-1:0]                     vc_stray_q;
  logic               [ReqVcs-1:0]                     vc_flow_q;
  seq_t               [ReqVcs-1:0]                     vc_seq_q;
  word_t              [ReqVcs-1:0]                     vc_word_q;
  word_t              [ReqVcs-1:0]                     vc_word_last_q;
  link_count_t        [NumVcs-1:0]                     link_credits_q;

  // Network flit
  cld_flit_t                                           flit;
  cld_stream_header_t                                  header;
  logic                                                request;
  logic               [       1:0]                     vc_index;
  logic                                                send_head;
  logic                                                send_body;
  logic                                                send_credit;
  logic                                                send_stray;
  seq_t                                                pick_seq;
  slot_t                                               pick_slot;
  logic                                                send_tail;
  slot_t                                               body_slot;
  logic                                                stray_head_q;
  logic                                                credit_sent_q;
  cld_stream_header_t                                  credit_sent_header_q;

  // Receiver ports
  cld_credit_t                                         credit;
  cld_stream_word_t                                    word;
  logic                                                valid;
  logic                                                return_valid;
  cld_endpoint_t                                       return_src;
  window_t                                             return_count;
  logic                                                credit_packet_valid;
  cld_stream_header_t                                  credit_packet;
  logic                                                packet_discard;
  // verilator lint_off UNUSEDSIGNAL
  logic               [ Flows-1:0][StreamSeqWidth-1:0] expected;
  logic               [ Flows-1:0]                     busy;
  logic                                                idle;
  // verilator lint_on UNUSEDSIGNAL

  // Receive port order
  seq_t               [ Flows-1:0]                     out_seq_q;
  word_t              [ Flows-1:0]                     out_word_q;
  logic                                                frame_open_q;
  logic                                                frame_flow_q;
  logic               [ Flows-1:0]                     peer_match;
  logic                                                out_flow;
  slot_t                                               out_slot;
  logic                                                out_end;
  logic                                                credit_flow_hit;
  logic                                                credit_flow;

  // Checks
  logic                                                link_spare;
  logic                                                discard_wrong;
  logic                                                return_wrong;
  logic                                                credit_wrong;
  logic                                                window_spare;
  logic                                                word_unknown;
  logic                                                word_early;
  logic                                                word_wrong;
  logic                                                word_interleave;
  logic                                                slot_outside;

  // Sample the receive contexts during reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q <= cfg_enable_i;
      src_q <= cfg_src_i;
      base_q <= cfg_base_i;
      size_q <= cfg_size_i;
      tx_window_q <= cfg_tx_window_i;
      stray_q <= cfg_stray_i;
    end
  end

  // Check the contexts as the register block and software would set them
  // Windows are powers of two inside the slots, sources differ, and windows of enabled flows do
  // not overlap. The register block does not detect overlapping windows.
  always_comb begin
    cfg_legal = 1'b1;
    for (int f = 0; f < Flows; f++) begin
      size[f] = window_of(size_q[f]);
      tx_window[f] = window_of(tx_window_q[f]);
      if (size_q[f] > 2'd2 || 32'(base_q[f]) + 32'(size[f]) > Slots || tx_window_q[f] > size_q[f]) begin
        cfg_legal = 1'b0;
      end
      if (stray_q == src_q[f]) begin
        cfg_legal = 1'b0;
      end
      for (int g = 0; g < f; g++) begin
        if (enable_q[f] && enable_q[g] && (src_q[f] == src_q[g] ||
            (32'(base_q[f]) < 32'(base_q[g]) + 32'(size[g]) &&
             32'(base_q[g]) < 32'(base_q[f]) + 32'(size[f])))) begin
          cfg_legal = 1'b0;
        end
      end
    end
  end

  // Write each flow's window once after reset, as the register block would
  // Flow 0 takes its window in the first cycle after reset and flow 1 in the next. A context
  // shows its window and enable from the edge of its write, as the registers do.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
    end else begin
      loaded_q <= loaded_q | load_window;
    end
  end

  always_comb begin
    load_window = '0;
    load_base   = '0;
    load_size   = '0;
    for (int f = 0; f < Flows; f++) begin
      rx_enable[f] = enable_q[f] && loaded_q[f];
      rx_base[f]   = loaded_q[f] ? base_q[f] : '0;
      rx_size[f]   = loaded_q[f] ? size[f] : '0;
    end
    if (!loaded_q[0]) begin
      load_window[0] = 1'b1;
      load_base = base_q[0];
      load_size = size[0];
    end else if (!loaded_q[1]) begin
      load_window[1] = 1'b1;
      load_base = base_q[1];
      load_size = size[1];
    end
  end

  // Shape one flit from the free choices
  // A head takes a sequence number its sender has a window credit for and has not sent, so the
  // network returns the packets of a flow in any order. Stray heads come from a source that no
  // context knows and must be refused. A credit can come back while the packet's last word still
  // waits in the receive queue, so a sequence number four ahead also waits until that word has
  // left, which keeps the records of the two apart.
  assign request = net_vc_i < 3'(ReqVcs);
  assign vc_index = net_vc_i[1:0];
  assign pick_seq = credited_q[net_flow_i] + seq_t'(net_pick_i);
  assign pick_slot = slot_t'(pick_seq);
  assign send_stray = request && !vc_open_q[vc_index] && net_stray_i && stray_owed_q != '1;
  assign body_slot = slot_t'(vc_seq_q[vc_index]);

  always_comb begin
    send_head = 1'b0;
    send_body = 1'b0;
    send_credit = 1'b0;
    send_tail = 1'b0;
    header = '0;
    flit = '0;
    if (net_valid_i && net_vc_i < 3'(NumVcs) && link_credits_q[net_vc_i] != '0) begin
      if (!request) begin
        send_credit = 1'b1;
        send_tail = 1'b1;
        header.pkt_type = PktStreamCredit;
        header.credits = net_credits_i;
        header.src = cfg_stray_i;
        header.dst = Own;
      end else if (vc_open_q[vc_index]) begin
        send_body = 1'b1;
        send_tail = vc_word_q[vc_index] == vc_word_last_q[vc_index];
      end else begin
        send_head = send_stray || (rx_enable[net_flow_i] &&
            32'(net_pick_i) < 32'(tx_window[net_flow_i]) && !sent_q[net_flow_i][pick_slot] &&
            !pending_q[net_flow_i][pick_slot]);
        send_tail = net_abort_i;
        header.keep = {
          keep_of(net_flow_i, pick_seq, 2'd3),
          keep_of(net_flow_i, pick_seq, 2'd2),
          keep_of(net_flow_i, pick_seq, 2'd1),
          keep_of(net_flow_i, pick_seq, 2'd0)
        };
        header.word_last = net_word_last_i;
        header.last_single = net_last_single_i;
        header.frame_last = net_frame_last_i;
        header.frame_abort = net_abort_i;
        header.seq = send_stray ? seq_t'(net_credits_i) : pick_seq;
        header.pkt_type = PktStreamData;
        header.src = send_stray ? stray_q : src_q[net_flow_i];
        header.dst = Own;
      end
    end
    flit.valid = send_head || send_body || send_credit;
    flit.vc = net_vc_i;
    flit.head = send_head || send_credit;
    flit.tail = send_tail;
    if (send_body) begin
      flit.payload = FlitWidth'(tag_of(vc_stray_q[vc_index], vc_flow_q[vc_index],
                                       vc_seq_q[vc_index], vc_word_q[vc_index]));
    end else begin
      flit.payload = FlitWidth'(header);
    end
  end

  cld_ni_stream_rx #(
      .flit_t  (cld_flit_t),
      .credit_t(cld_credit_t),
      .FLOWS   (Flows),
      .SLOTS   (Slots)
  ) u_rx (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .node_id_i            (Own.node),
      .port_i               (Own.port),
      .flit_i               (flit),
      .credit_o             (credit),
      .word_o               (word),
      .valid_o              (valid),
      .ready_i              (ready_i),
      .side_reset_i         (1'b0),
      .flow_src_i           (src_q),
      .flow_enable_i        (rx_enable),
      .flow_base_i          (rx_base),
      .flow_size_i          (rx_size),
      .flow_load_i          ('0),
      .flow_expected_i      ('0),
      .flow_load_window_i   (load_window),
      .flow_load_base_i     (load_base),
      .flow_load_size_i     (load_size),
      .flow_expected_o      (expected),
      .flow_busy_o          (busy),
      .return_valid_o       (return_valid),
      .return_src_o         (return_src),
      .return_count_o       (return_count),
      .credit_packet_valid_o(credit_packet_valid),
      .credit_packet_o      (credit_packet),
      .credit_packet_taken_i(credit_taken_i),
      .packet_discard_o     (packet_discard),
      .idle_o               (idle)
  );

  // Check that an accepted head is placed inside its flow's window
  // The slot is read inside the receiver, because a packet placed outside the window shows at
  // the receive port only once another packet lands on the same slot or a reader reaches it.
  always_comb begin
    slot_outside = u_rx.accept &&
        32'(slot_t'(u_rx.match_slot - base_q[u_rx.match_flow_q])) >= 32'(size[u_rx.match_flow_q]);
  end

  // Name the flow of the receive word and of the credit packet
  always_comb begin
    out_flow = 1'b0;
    credit_flow_hit = 1'b0;
    credit_flow = 1'b0;
    for (int f = Flows - 1; f >= 0; f--) begin
      peer_match[f] = enable_q[f] && src_q[f] == word.peer;
      if (peer_match[f]) out_flow = 1'(f);
      if (enable_q[f] && src_q[f] == credit_packet.dst) begin
        credit_flow_hit = 1'b1;
        credit_flow = 1'(f);
      end
    end
  end

  assign out_slot = slot_t'(out_seq_q[out_flow]);
  assign out_end = abort_q[out_flow][out_slot] ||
      out_word_q[out_flow] == word_last_q[out_flow][out_slot];

  // Follow the senders, the links and the receive port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credited_q <= '0;
      sent_q <= '0;
      arrived_q <= '0;
      pending_q <= '0;
      stray_owed_q <= '0;
      vc_open_q <= '0;
      link_credits_q <= {NumVcs{link_count_t'(VcDepth)}};
      stray_head_q <= 1'b0;
      credit_sent_q <= 1'b0;
      credit_sent_header_q <= '0;
      out_seq_q <= '0;
      out_word_q <= '0;
      frame_open_q <= 1'b0;
      frame_flow_q <= 1'b0;
    end else begin
      // Return and spend link credits
      for (int v = 0; v < NumVcs; v++) begin
        link_credits_q[v] <= link_credits_q[v]
            - link_count_t'(flit.valid && flit.vc == cld_vc_t'(v))
            + link_count_t'(credit.valid && credit.vc == cld_vc_t'(v));
      end

      // Start and continue packets
      stray_head_q <= send_head && send_stray;
      credit_sent_q <= send_credit;
      credit_sent_header_q <= header;
      if (send_head && !send_stray) begin
        sent_q[net_flow_i][pick_slot] <= 1'b1;
        pending_q[net_flow_i][pick_slot] <= 1'b1;
        arrived_q[net_flow_i][pick_slot] <= net_abort_i;
        word_last_q[net_flow_i][pick_slot] <= net_word_last_i;
        frame_last_q[net_flow_i][pick_slot] <= net_frame_last_i || net_abort_i;
        last_single_q[net_flow_i][pick_slot] <= net_last_single_i && !net_abort_i;
        abort_q[net_flow_i][pick_slot] <= net_abort_i;
      end
      if (send_head && send_stray) begin
        stray_owed_q <= stray_owed_q + 1'b1;
      end
      if (send_head && !send_tail) begin
        vc_open_q[vc_index] <= 1'b1;
        vc_stray_q[vc_index] <= send_stray;
        vc_flow_q[vc_index] <= net_flow_i;
        vc_seq_q[vc_index] <= header.seq;
        vc_word_q[vc_index] <= '0;
        vc_word_last_q[vc_index] <= net_word_last_i;
      end
      if (send_body) begin
        vc_word_q[vc_index] <= vc_word_q[vc_index] + 1'b1;
        if (send_tail) begin
          vc_open_q[vc_index] <= 1'b0;
          if (!vc_stray_q[vc_index]) begin
            arrived_q[vc_flow_q[vc_index]][body_slot] <= 1'b1;
          end
        end
      end

      // Give window credits back to the senders and retire their slots
      if (credit_packet_valid && credit_taken_i) begin
        if (credit_packet.dst == stray_q) begin
          stray_owed_q <= stray_owed_q - 1'b1 + 3'(send_head && send_stray);
        end else if (credit_flow_hit) begin
          credited_q[credit_flow] <= credited_q[credit_flow] + seq_t'(credit_packet.credits);
          for (int s = 0; s < Slots; s++) begin
            if (32'(slot_t'(slot_t'(s) - slot_t'(credited_q[credit_flow]))) <
                32'(credit_packet.credits)) begin
              sent_q[credit_flow][s] <= 1'b0;
            end
          end
        end
      end

      // Take words at the receive port
      if (valid && ready_i && peer_match != '0) begin
        out_word_q[out_flow] <= out_end ? '0 : out_word_q[out_flow] + 1'b1;
        if (out_end) begin
          out_seq_q[out_flow] <= out_seq_q[out_flow] + 1'b1;
          pending_q[out_flow][out_slot] <= 1'b0;
        end
        frame_open_q <= !word.last;
        frame_flow_q <= out_flow;
      end
    end
  end

  // Evaluate the checks
  always_comb begin
    // Link credits and refusals
    link_spare = credit.valid && (credit.vc >= cld_vc_t'(NumVcs) ||
                                  link_credits_q[credit.vc] == link_count_t'(VcDepth));
    discard_wrong = packet_discard != stray_head_q;
    return_wrong = return_valid != credit_sent_q ||
        (return_valid && (return_src != credit_sent_header_q.src ||
                          return_count != credit_sent_header_q.credits));

    // Window credits go back to a known source, once
    credit_wrong = credit_packet_valid &&
        (credit_packet.src != Own || credit_packet.pkt_type != PktStreamCredit ||
         (credit_packet.dst == stray_q ? (credit_packet.credits != window_t'(1) ||
                                          stray_owed_q == '0) : !credit_flow_hit));
    window_spare = 1'b0;
    if (credit_packet_valid && credit_packet.dst != stray_q && credit_flow_hit) begin
      window_spare = credit_packet.credits > tx_window[credit_flow];
      for (int s = 0; s < Slots; s++) begin
        if (32'(slot_t'(slot_t'(s) - slot_t'(credited_q[credit_flow]))) <
            32'(credit_packet.credits) &&
            !(sent_q[credit_flow][s] && arrived_q[credit_flow][s])) begin
          window_spare = 1'b1;
        end
      end
    end

    // Receive words leave in per-flow order, each once, after their packet arrived
    word_unknown = valid && peer_match == '0;
    word_early = valid && peer_match != '0 &&
        (!pending_q[out_flow][out_slot] || !arrived_q[out_flow][out_slot]);
    word_wrong = valid && peer_match != '0 && (abort_q[out_flow][out_slot] ?
        (word.keep != '0 || !word.error || !word.last || word.single) :
        (word.data[TagWidth-1:0] != tag_of(1'b0, out_flow, out_seq_q[out_flow], out_word_q[out_flow]
        ) || word.keep != keep_of(out_flow, out_seq_q[out_flow], out_word_q[out_flow]) ||
        word.error || word.last != (out_end && frame_last_q[out_flow][out_slot]) ||
        word.single != (out_end && last_single_q[out_flow][out_slot])));
    word_interleave = valid && frame_open_q && out_flow != frame_flow_q;
  end

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (cfg_legal);
    end
  end

  // Reach two packets of one flow that arrive in reverse order and leave in order
  logic reversed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reversed_q <= 1'b0;
    end else if (send_body && send_tail && !vc_stray_q[vc_index] && !vc_flow_q[vc_index] &&
                 vc_seq_q[vc_index] == seq_t'(1) && !arrived_q[0][0]) begin
      reversed_q <= 1'b1;
    end
  end

  // Reach the reverse order, a refused packet's credit, credits to both flows and a full window
  always_comb begin
    if (started_q && rst_ni) begin
      cover (reversed_q && valid && ready_i && out_flow == 1'b0 && out_seq_q[0] == seq_t'(1) &&
             out_end);
      cover (stray_head_q && credit_packet_valid && credit_packet.dst == stray_q);
      cover (credited_q[0] == seq_t'(2) && credited_q[1] != '0);
      cover (rx_size[0] == window_t'(Slots) && u_rx.slot_valid_q == '1);
    end
  end

  // Order, credit and refusal checks, bounded
  if (ORDER_CHECKS) begin : gen_order_checks
    always_comb begin
      if (started_q && rst_ni) begin
        assert (!link_spare);
        assert (!discard_wrong);
        assert (!return_wrong);
        assert (!credit_wrong);
        assert (!window_spare);
        assert (!word_unknown);
        assert (!word_early);
        assert (!word_wrong);
        assert (!word_interleave);
      end
    end
  end

  // Window placement, proved by induction
  if (WINDOW_CHECKS) begin : gen_window_checks
    always_comb begin
      if (started_q && rst_ni) begin
        assert (!slot_outside);
      end
    end
  end
`endif

endmodule
