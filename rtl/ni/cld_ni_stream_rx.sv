// Stream ejection and receive contexts

module cld_ni_stream_rx
  import cld_pkg::*;
#(
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    parameter int unsigned FLOWS = StreamFlows,
    parameter int unsigned SLOTS = StreamSlots,
    localparam int unsigned Flows = FLOWS,
    localparam int unsigned FlowIndexWidth = $clog2(FLOWS),
    localparam int unsigned SlotWidth = $clog2(SLOTS)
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
    input  cld_endpoint_t [            Flows-1:0]                        flow_src_i,
    input  logic          [            Flows-1:0]                        flow_enable_i,
    input  logic          [            Flows-1:0][        SlotWidth-1:0] flow_base_i,
    input  logic          [            Flows-1:0][StreamWindowWidth-1:0] flow_size_i,
    input  logic          [            Flows-1:0]                        flow_load_i,
    input  logic          [   StreamSeqWidth-1:0]                        flow_expected_i,
    input  logic          [            Flows-1:0]                        flow_load_window_i,
    input  logic          [        SlotWidth-1:0]                        flow_load_base_i,
    // Only the size bits below the slot count build the mask.
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [StreamWindowWidth-1:0]                        flow_load_size_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic          [            Flows-1:0][   StreamSeqWidth-1:0] flow_expected_o,
    output logic          [            Flows-1:0]                        flow_busy_o,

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

  localparam int unsigned Slots = SLOTS;
  localparam int unsigned ReqVcs = 3;
  localparam int unsigned WordIndexWidth = $clog2(WordsPerBlock);
  localparam int unsigned DataWidth = WordBytes * 8;
  localparam int unsigned StreamHeaderWidth = $bits(cld_stream_header_t);
  localparam int unsigned LinkCountWidth = $clog2(VcDepth + 1);
  localparam int unsigned RefusedDepth = 3 * VcDepth;
  localparam int unsigned HeldWidth = $clog2(SLOTS + 2);

  typedef logic [FlowIndexWidth-1:0] flow_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [WordIndexWidth-1:0] word_t;
  typedef logic [StreamWindowWidth-1:0] window_t;
  typedef logic [StreamSeqWidth-1:0] seq_t;
  typedef logic [LinkCountWidth-1:0] link_count_t;
  typedef logic [HeldWidth-1:0] held_t;

  typedef struct packed {
    cld_endpoint_t src;
    cld_vc_t       vc;
  } refused_t;

  // Ejection
  credit_t credit_q;
  // Route sideband, the destination and the express mark are not needed here.
  // verilator lint_off UNUSEDSIGNAL
  flit_t flit_q;
  cld_stream_header_t header;
  // verilator lint_on UNUSEDSIGNAL
  logic response;
  logic [1:0] vc_index;
  logic data_head;
  logic data_body;

  // Context match on arrival
  // Only the type, source and sequence number are read before the flit is registered.
  // verilator lint_off UNUSEDSIGNAL
  cld_stream_header_t arrive_header;
  // verilator lint_on UNUSEDSIGNAL
  logic arrive_data_head;
  logic [Flows-1:0] flow_hit;
  logic [Flows-1:0] flow_in_window;
  logic match_hit;
  flow_t match_flow;
  logic match_in_window;
  slot_t match_mask;
  logic arrive_accept;
  logic arrive_refuse;
  logic accept_q;
  logic refuse_q;
  flow_t match_flow_q;
  slot_t match_slot_q;
  logic accept;
  slot_t match_slot;

  // Link credits
  logic arrive_free;
  link_count_t [NumVcs-1:0] link_wait_q;
  logic [NumVcs-1:0] link_wait_any;
  logic [NumVcs-1:0] link_grant;
  cld_vc_t link_vc;
  logic link_release;
  cld_vc_t release_vc;

  // Per-VC packet state
  logic [ReqVcs-1:0] vc_active_q;
  logic [ReqVcs-1:0] vc_accept_q;
  slot_t [ReqVcs-1:0] vc_slot_q;
  word_t [ReqVcs-1:0] vc_word_q;
  logic write_valid;
  slot_t write_slot;
  word_t write_word;
  logic slot_done;
  slot_t slot_done_slot;

  // Slots
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][WordsPerBlock-1:0][WordBytes-1:0] slot_keep_q;
  word_t [Slots-1:0] slot_word_last_q;
  logic [Slots-1:0] slot_last_single_q;
  logic [Slots-1:0] slot_frame_last_q;
  logic [Slots-1:0] slot_abort_q;

  // Flows
  seq_t [Flows-1:0] expected_q;
  slot_t load_mask;
  logic [Flows-1:0] advance;
  slot_t [Flows-1:0] head_slot_q;
  logic [Flows-1:0] head_ready_q;
  logic [Flows-1:0] refresh_q;
  logic [Flows-1:0] head_ready;
  held_t [Flows-1:0] held_q;
  logic [Flows-1:0] skip_q;
  logic lock_valid_q;
  flow_t lock_flow_q;
  logic [Flows-1:0] candidate;
  logic [Flows-1:0] grant;
  flow_t load_flow;
  slot_t load_slot;
  logic load_drop;
  logic load_allowed;
  logic load;
  logic finish;
  flow_t finish_flow;
  slot_t read_slot;

  // Credits owed
  window_t [Flows-1:0] owed_q;
  logic [Flows-1:0] owed_any;
  logic [Flows:0] pick_request;
  logic [Flows:0] pick_grant;
  logic pick_refused;
  flow_t owed_flow;
  logic refused_push_ready;
  logic refused_valid;
  refused_t refused_front;
  logic [$clog2(RefusedDepth+1)-1:0] unused_refused_level;
  logic stage;
  logic staged_q;
  cld_stream_header_t credit_header_q;

  // Decode the arriving flit
  assign arrive_header = cld_stream_header_t'(flit_i.payload[StreamHeaderWidth-1:0]);
  assign arrive_data_head = flit_i.valid && flit_i.head && flit_i.vc < VcRspEscape &&
      arrive_header.pkt_type == PktStreamData;

  // Match the source and check the window
  for (genvar f = 0; f < Flows; f++) begin : gen_match
    seq_t distance;

    assign flow_hit[f] = flow_enable_i[f] && flow_src_i[f] == arrive_header.src;
    assign distance = arrive_header.seq - expected_q[f];
    assign flow_in_window[f] = distance < StreamSeqWidth'(flow_size_i[f]);
  end

  always_comb begin
    match_hit = 1'b0;
    match_flow = '0;
    match_in_window = 1'b0;
    for (int f = Flows - 1; f >= 0; f--) begin
      if (flow_hit[f]) begin
        match_hit = 1'b1;
        match_flow = flow_t'(f);
        match_in_window = flow_in_window[f];
      end
    end
  end

  assign arrive_accept = arrive_data_head && match_hit && match_in_window;
  assign arrive_refuse = arrive_data_head && !arrive_accept;
  // The mask of a 64-slot window wraps to all ones.
  assign match_mask = flow_size_i[match_flow][SlotWidth-1:0] - 1'b1;

  // Register the flit and the match
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q <= '0;
      accept_q <= 1'b0;
      refuse_q <= 1'b0;
      match_flow_q <= '0;
      match_slot_q <= '0;
    end else begin
      flit_q <= flit_i;
      accept_q <= arrive_accept;
      refuse_q <= arrive_refuse;
      match_flow_q <= match_flow;
      match_slot_q <= flow_base_i[match_flow] + (arrive_header.seq[SlotWidth-1:0] & match_mask);
    end
  end

  assign accept = accept_q;
  assign match_slot = match_slot_q;

  // Return link credits
  // Hold a refused head's credit until its source leaves the refused queue, so the queue
  // needs no more entries than the request VCs have buffers. A refused packet may then wait
  // in the router, which cannot deadlock because the queue drains as credit packets in the
  // response class, and every endpoint always sinks those. Waiting credits go first, in age
  // order, so that a saturated ejection link cannot hold them back.
  assign arrive_free = flit_i.valid && !arrive_refuse;

  for (genvar v = 0; v < NumVcs; v++) begin : gen_link_wait
    assign link_wait_any[v] = link_wait_q[v] != '0;
  end

  cld_arb_prio_age #(
      .N(NumVcs),
      .LEVELS(2)
  ) u_link_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(link_wait_any),
      .level_i('0),
      .gnt_o(link_grant),
      .update_i(link_wait_any != '0)
  );

  assign link_vc = cld_vc_t'(onehot_index(64'(link_grant)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      link_wait_q <= '0;
    end else begin
      credit_q <= '0;
      if (link_wait_any != '0) begin
        credit_q.valid <= 1'b1;
        credit_q.vc <= link_vc;
      end else if (arrive_free) begin
        credit_q.valid <= 1'b1;
        credit_q.vc <= flit_i.vc;
      end
      for (int v = 0; v < NumVcs; v++) begin
        link_wait_q[v] <= link_wait_q[v] - link_count_t'(link_grant[v])
            + link_count_t'(arrive_free && (link_wait_any != '0) && flit_i.vc == cld_vc_t'(v))
            + link_count_t'(link_release && release_vc == cld_vc_t'(v));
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

  // Report a refused packet
  assign packet_discard_o = refuse_q;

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
  assign write_slot = vc_slot_q[vc_index];
  assign write_word = vc_word_q[vc_index];

  // Note the slot that a tail completes
  assign slot_done = flit_q.tail && (accept || write_valid);
  assign slot_done_slot = accept ? match_slot : write_slot;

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

  // Hold each flow's head slot
  // The head slot is registered to keep the window arithmetic out of the flow arbiter. It
  // takes every change of the sequence number, base and size at the same edge as they do,
  // and the step after a load is computed ahead so that the grant only selects it.
  assign load_mask = flow_load_size_i[SlotWidth-1:0] - 1'b1;

  for (genvar f = 0; f < Flows; f++) begin : gen_head_slot
    slot_t mask;
    slot_t offset;
    slot_t step;
    slot_t head_step;
    slot_t head_reload;
    slot_t window_stay;
    slot_t window_step;
    slot_t ahead_slot;
    logic  ahead_ready;
    logic  ahead_done;
    logic  head_done;

    assign mask = flow_size_i[f][SlotWidth-1:0] - 1'b1;
    assign offset = expected_q[f][SlotWidth-1:0];
    assign step = offset + 1'b1;
    assign head_step = flow_base_i[f] + (step & mask);
    assign head_reload = flow_base_i[f] + (flow_expected_i[SlotWidth-1:0] & mask);
    assign window_stay = flow_load_base_i + (offset & load_mask);
    assign window_step = flow_load_base_i + (step & load_mask);
    assign advance[f] = load && load_flow == flow_t'(f);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_slot_q[f] <= '0;
      end else if (flow_load_window_i[f]) begin
        head_slot_q[f] <= advance[f] ? window_step : window_stay;
      end else if (flow_load_i[f]) begin
        head_slot_q[f] <= head_reload;
      end else if (advance[f]) begin
        head_slot_q[f] <= head_step;
      end
    end

    // Hold the ready flag of the head slot
    // The flag keeps the slot select out of the flow arbiter. The next slot's flag is selected
    // ahead of the grant. After a register write the flow waits one cycle while its flag is
    // read again from the new head slot.
    assign ahead_slot  = refresh_q[f] ? head_slot_q[f] : head_step;
    assign ahead_ready = slot_valid_q[ahead_slot];
    assign ahead_done  = slot_done && slot_done_slot == ahead_slot;
    assign head_done   = slot_done && slot_done_slot == head_slot_q[f];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_ready_q[f] <= 1'b0;
        refresh_q[f] <= 1'b0;
      end else begin
        refresh_q[f] <= flow_load_window_i[f] || flow_load_i[f];
        if (flow_load_window_i[f] || flow_load_i[f]) begin
          head_ready_q[f] <= 1'b0;
        end else if (refresh_q[f]) begin
          head_ready_q[f] <= ahead_ready || ahead_done;
        end else if (advance[f]) begin
          // A one-slot window steps onto the slot being loaded
          head_ready_q[f] <= (ahead_ready && mask != '0) || ahead_done;
        end else if (head_done) begin
          head_ready_q[f] <= 1'b1;
        end
      end
    end
  end

  // Find each flow's next packet
  for (genvar f = 0; f < Flows; f++) begin : gen_head
    assign head_ready[f] = flow_enable_i[f] && (flow_size_i[f] != '0) && head_ready_q[f];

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

  assign load_flow = flow_t'(onehot_index(64'(grant)));

  assign load_slot = head_slot_q[load_flow];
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

  // Count each flow's packets from arrival until read
  // A window moves only while this count is zero and no data head arrives, so no packet of the
  // flow sits in the old window. Any arriving head counts, which keeps the context match off the
  // register write path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int f = 0; f < Flows; f++) begin
        held_q[f] <= held_q[f] + held_t'(arrive_accept && match_flow == flow_t'(f))
            - held_t'(finish && finish_flow == flow_t'(f));
      end
    end
  end

  for (genvar f = 0; f < Flows; f++) begin : gen_busy
    assign flow_busy_o[f] = (held_q[f] != '0) || arrive_data_head;
  end

  // Read packets out in order
  cld_ni_stream_rx_read #(
      .FLOWS(FLOWS),
      .SLOTS(SLOTS)
  ) u_read (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .side_reset_i      (side_reset_i),
      .load_i            (load),
      .load_flow_i       (load_flow),
      .load_slot_i       (load_slot),
      .load_word_last_i  (slot_word_last_q[load_slot]),
      .read_slot_o       (read_slot),
      .read_keep_i       (slot_keep_q[read_slot]),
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

  // Queue the sources of refused packets
  cld_fifo #(
      .T(refused_t),
      .DEPTH(RefusedDepth)
  ) u_refused_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(refuse_q),
      .push_ready_o(refused_push_ready),
      .push_data_i('{src: header.src, vc: flit_q.vc}),
      .pop_valid_o(refused_valid),
      .pop_ready_i(stage && pick_refused),
      .pop_data_o(refused_front),
      .level_o(unused_refused_level)
  );

  assign link_release = stage && pick_refused;
  assign release_vc   = refused_front.vc;

  // Pick a flow that is owed credits or a refused source
  for (genvar f = 0; f < Flows; f++) begin : gen_owed
    assign owed_any[f] = owed_q[f] != '0;
  end

  assign pick_request = {refused_valid, owed_any};

  cld_arb_prio_age #(
      .N(Flows + 1),
      .LEVELS(2)
  ) u_owed_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(pick_request),
      .level_i('0),
      .gnt_o(pick_grant),
      .update_i(stage)
  );

  assign owed_flow = flow_t'(onehot_index(64'(pick_grant[Flows-1:0])));

  assign pick_refused = pick_grant[Flows];
  assign stage = (!staged_q || credit_packet_taken_i) && (pick_request != '0);

  // Count credits owed and batch them into one packet per flow
  // A refused packet gets a credit packet of its own, sent to the source in its header.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      staged_q <= 1'b0;
      credit_header_q <= '0;
    end else begin
      for (int f = 0; f < Flows; f++) begin
        owed_q[f] <= ((stage && pick_grant[f]) ? '0 : owed_q[f]) +
            window_t'(finish && finish_flow == flow_t'(f));
      end
      if (stage) begin
        staged_q <= 1'b1;
        credit_header_q <= '0;
        credit_header_q.credits <= pick_refused ? window_t'(1) : owed_q[owed_flow];
        credit_header_q.pkt_type <= PktStreamCredit;
        credit_header_q.src <= '{port: port_i, node: node_id_i};
        credit_header_q.dst <= pick_refused ? refused_front.src : flow_src_i[owed_flow];
      end else if (credit_packet_taken_i) begin
        staged_q <= 1'b0;
      end
    end
  end

  assign credit_packet_valid_o = staged_q;
  assign credit_packet_o = credit_header_q;
  assign idle_o = !staged_q && (pick_request == '0) && !refuse_q && (link_wait_q == '0);

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !slot_valid_q[match_slot])
  else $error("cld_ni_stream_rx: packet landed on a full slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept |-> 32'(flow_base_i[match_flow_q]) + 32'(flow_size_i[match_flow_q]) <= Slots)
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

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load && accept |-> match_slot != load_slot)
  else $error("cld_ni_stream_rx: packet landed on the slot being loaded");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(flow_load_window_i != '0 && flow_load_i != '0))
  else $error("cld_ni_stream_rx: window and sequence number written together");

  for (genvar f = 0; f < Flows; f++) begin : gen_flow_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(owed_q[f]) <= StreamMaxWindow)
    else $error("cld_ni_stream_rx: more credits owed than a window holds");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     head_slot_q[f] == slot_t'(flow_base_i[f] + (expected_q[f][SlotWidth-1:0] &
                     slot_t'(flow_size_i[f][SlotWidth-1:0] - 1'b1))))
    else $error("cld_ni_stream_rx: held head slot differs from the window");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     flow_enable_i[f] && flow_size_i[f] != '0 && !refresh_q[f] |->
                     head_ready_q[f] == slot_valid_q[head_slot_q[f]])
    else $error("cld_ni_stream_rx: held ready flag differs from the head slot");

    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_q[f]) <= Slots + 1)
    else $error("cld_ni_stream_rx: more packets held than the slots and the read engine take");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     finish && finish_flow == flow_t'(f) |-> held_q[f] != '0)
    else $error("cld_ni_stream_rx: packet read that was never counted");
  end

  logic [ReqVcs-1:0][LinkCountWidth-1:0] link_held_q;

  // Count link credits held for refused heads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_held_q <= '0;
    end else begin
      for (int v = 0; v < ReqVcs; v++) begin
        link_held_q[v] <= link_held_q[v] + link_count_t'(arrive_refuse && flit_i.vc == cld_vc_t'(v))
            - link_count_t'(link_release && release_vc == cld_vc_t'(v));
      end
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : gen_link_checks
    if (v < ReqVcs) begin : gen_request
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       32'(link_held_q[v]) + 32'(link_wait_q[v]) <= VcDepth)
      else $error("cld_ni_stream_rx: more link credits held than the router has buffers");
    end else begin : gen_response
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(link_wait_q[v]) <= VcDepth)
      else $error("cld_ni_stream_rx: more link credits waiting than the router has buffers");
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) refuse_q |-> refused_push_ready)
  else $error("cld_ni_stream_rx: refused queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) link_release |-> release_vc < VcRspEscape)
  else $error("cld_ni_stream_rx: refused packet on a response VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credit_packet_valid_o |-> credit_packet_o.credits != '0)
  else $error("cld_ni_stream_rx: credit packet without credits");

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
