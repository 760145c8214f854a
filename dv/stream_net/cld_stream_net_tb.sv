// Stream network-side testbench

module cld_stream_net_tb;
  import cld_pkg::*;

  localparam cld_cfg_t CFG = CldSmallCfg;
  localparam int Endpoints = 3;
  localparam int Vcs = NumVcs;
  localparam longint CycleLimit = 400000;
  localparam int StallLimit = 20000;

  // Frame offered at a transmit port
  class frame_c;
    int src;
    int dst;
    cld_endpoint_t tdest;
    bit bad;
    bit lost;
    cld_stream_word_t words[$];
    longint start_cycle;
    int accepted;
    bit cut;
  endclass

  // Packet inside the link model
  class packet_c;
    int src;
    int dst;
    cld_vc_t vc;
    cld_flit_t flits[$];
    longint due;
  endclass

  // Clock, reset and DUT ports
  logic clk = 0;
  logic rst_n = 1;
  always #5 clk = ~clk;

  cld_endpoint_t [Endpoints-1:0] endpoint;
  cld_stream_word_t [Endpoints-1:0] tx_word;
  logic [Endpoints-1:0] tx_valid;
  logic [Endpoints-1:0] tx_ready;
  cld_stream_word_t [Endpoints-1:0] rx_word;
  logic [Endpoints-1:0] rx_valid;
  logic [Endpoints-1:0] rx_ready;
  logic [Endpoints-1:0] side_reset;
  cld_flit_t [Endpoints-1:0] inj_flit;
  cld_credit_t [Endpoints-1:0] inj_credit;
  cld_flit_t [Endpoints-1:0] ej_flit;
  cld_credit_t [Endpoints-1:0] ej_credit;
  logic [Endpoints-1:0][MaxNodes-1:0] dest_valid;
  cld_cfgbus_req_t cfg_req;
  cld_cfgbus_rsp_t [Endpoints-1:0] cfg_rsp;
  logic [Endpoints-1:0] idle;
  cld_unroute_t [Endpoints-1:0] unroute;
  logic [Endpoints-1:0] irq;

  // Two tiles and one access point of the small mesh
  assign endpoint[0] = '{node: 6'd0, port: PortLocal};
  assign endpoint[1] = '{node: 6'd15, port: PortLocal};
  assign endpoint[2] = '{node: 6'd4, port: PortEast};

  for (genvar e = 0; e < Endpoints; e++) begin : gen_dut
    cld_ni_stream_net #(
        .CFG(CFG)
    ) dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .node_id_i   (endpoint[e].node),
        .port_i      (endpoint[e].port),
        .tx_word_i   (tx_word[e]),
        .tx_valid_i  (tx_valid[e]),
        .tx_ready_o  (tx_ready[e]),
        .rx_word_o   (rx_word[e]),
        .rx_valid_o  (rx_valid[e]),
        .rx_ready_i  (rx_ready[e]),
        .side_reset_i(side_reset[e]),
        .inj_flit_o  (inj_flit[e]),
        .inj_credit_i(inj_credit[e]),
        .ej_flit_i   (ej_flit[e]),
        .ej_credit_o (ej_credit[e]),
        .dest_valid_i(dest_valid[e]),
        .cfg_req_i   (cfg_req),
        .cfg_rsp_o   (cfg_rsp[e]),
        .idle_o      (idle[e]),
        .unroute_o   (unroute[e]),
        .irq_o       (irq[e])
    );
  end

  // Test state
  string test_name;
  int seed;
  int errors = 0;
  longint cycles = 0;
  longint last_progress = 0;
  int window_size = 16;
  int frames_per_endpoint = 200;
  int max_words = 12;
  int max_delay = 60;
  int fixed_delay = -1;
  longint delivery_cycle[$];
  bit express_flows = 0;
  bit rx_stall = 1;
  bit tx_gaps = 1;
  bit traffic_on = 0;
  bit allow_skip[Endpoints];
  longint reset_end[Endpoints];
  bit pause_pair[Endpoints][Endpoints];
  bit rx_hold[Endpoints];
  int pair_budget[Endpoints][Endpoints];

  frame_c send_queue[Endpoints][$];
  frame_c expected[Endpoints][Endpoints][$];
  frame_c current_tx[Endpoints];
  int tx_index[Endpoints];
  cld_stream_word_t rx_frame[Endpoints][$];
  int rx_frame_src[Endpoints];
  int frames_expected = 0;
  int frames_delivered = 0;
  int frames_cut = 0;
  int frames_skipped = 0;
  int bad_frames = 0;
  int unroute_pulses = 0;
  int data_heads_in_drain = 0;
  int drain_cycles = 0;

  // Link model state
  packet_c assembly[Endpoints][Vcs];
  packet_c pool[Endpoints][$];
  packet_c delivering[Endpoints][Vcs];
  int deliver_index[Endpoints][Vcs];
  int ej_credits[Endpoints][Vcs];
  longint credit_due[Endpoints][$];
  cld_vc_t credit_vc[Endpoints][$];
  int outstanding[Endpoints][Endpoints];
  bit sending_frame[Endpoints][Endpoints];
  longint data_head_cycle[Endpoints];
  int express_flits[Endpoints];
  longint express_start;
  int packets_in_network = 0;
  int data_packets = 0;
  int credit_packets = 0;
  int flow_packets[Endpoints][Endpoints];
  bit express_flow[Endpoints][Endpoints];
  bit hold_inj_credits[Endpoints];
  int refused_level_max = 0;
  int refused_aborts = 0;
  bit refusing = 0;
  bit refused_pair[Endpoints][Endpoints];
  int refused_in[Endpoints];
  int refused_out[Endpoints];
  int idle_early = 0;
  int heads_delivered[Endpoints][Endpoints];

  function automatic int endpoint_index(cld_endpoint_t value);
    for (int e = 0; e < Endpoints; e++) begin
      if (endpoint[e] == value) return e;
    end
    return -1;
  endfunction

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  // Configuration bus access, one at a time
  task automatic cfg_access(input int e, input bit write, input logic [7:0] offset,
                            input logic [31:0] wdata, output logic [31:0] rdata, output bit ack,
                            output bit err);
    cfg_req.valid <= 1'b1;
    cfg_req.write <= write;
    cfg_req.node <= endpoint[e].node;
    cfg_req.offset <= OffsetStreamBase + 12'(32'(endpoint[e].port) * StreamBlockBytes) +
        12'(offset);
    cfg_req.wdata <= write ? wdata : '0;
    @(posedge clk);
    cfg_req.valid <= 1'b0;
    cfg_req.write <= 1'b0;
    @(posedge clk);
    ack   = 0;
    err   = 0;
    rdata = '0;
    for (int k = 0; k < Endpoints; k++) begin
      ack |= cfg_rsp[k].ack;
      err |= cfg_rsp[k].err;
      rdata |= cfg_rsp[k].rdata;
    end
    @(posedge clk);
  endtask

  task automatic cfg_write(input int e, input logic [7:0] offset, input logic [31:0] wdata,
                           input bit expect_err = 0);
    logic [31:0] rdata;
    bit ack;
    bit err;
    cfg_access(e, 1, offset, wdata, rdata, ack, err);
    if (!ack || err != expect_err) begin
      $display("ERROR %s: write endpoint %0d offset 0x%02h data 0x%08h ack %0b err %0b", test_name,
               e, offset, wdata, ack, err);
      errors++;
    end
  endtask

  task automatic cfg_read(input int e, input logic [7:0] offset, output logic [31:0] rdata);
    bit ack;
    bit err;
    cfg_access(e, 0, offset, '0, rdata, ack, err);
    if (!ack || err) begin
      $display("ERROR %s: read endpoint %0d offset 0x%02h ack %0b err %0b", test_name, e, offset,
               ack, err);
      errors++;
    end
  endtask

  task automatic check_read(input int e, input logic [7:0] offset, input logic [31:0] expect_value);
    logic [31:0] rdata;
    cfg_read(e, offset, rdata);
    if (rdata !== expect_value) begin
      $display("ERROR %s: endpoint %0d offset 0x%02h read 0x%08h, expected 0x%08h", test_name, e,
               offset, rdata, expect_value);
      errors++;
    end
  endtask

  // Set up the flows of every endpoint: context 0 to the next endpoint, 1 to the one after
  task automatic setup_flows(input int window);
    // A 64-packet window takes every slot, so only context 0 is used then
    for (int e = 0; e < Endpoints; e++) begin
      for (int f = 0; f < ((window == 64) ? 1 : 2); f++) begin
        int peer;
        peer = (e + 1 + f) % Endpoints;
        express_flow[e][peer] = express_flows;
        cfg_write(e, OffsetStreamTxFlow + 8'(4 * f), {
                  8'b0, 1'b0, 7'(window), express_flows, 6'b0, 9'(endpoint[peer])});
        cfg_write(e, OffsetStreamRxWindow + 8'(8 * f), {9'b0, 7'(window), 10'b0, 6'(f * 32)});
        cfg_write(e, OffsetStreamRxFlow + 8'(8 * f), {
                  16'b0, 1'b1, 6'b0, 9'(endpoint[(e+2-f)%Endpoints])});
      end
    end
  endtask

  // Draw one frame of random length and TKEEP
  function automatic frame_c new_frame(input int src, input int dst);
    frame_c frame;
    int length;
    frame = new;
    frame.src = src;
    frame.dst = dst;
    frame.tdest = endpoint[dst];
    frame.bad = 0;
    frame.lost = 0;
    length = 1 + $urandom_range(max_words - 1);
    if (chance(30) != 0) length = 4 * (1 + $urandom_range(2));
    for (int w = 0; w < length; w++) begin
      cld_stream_word_t word;
      word.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      word.keep = (chance(80) != 0) ? '1 : $urandom;
      word.last = (w == length - 1);
      word.single = word.last && (chance(40) != 0);
      word.error = 0;
      word.peer = frame.tdest;
      frame.words.push_back(word);
    end
    return frame;
  endfunction

  // Build a frame of a given length with every byte kept
  function automatic frame_c fixed_frame(input int src, input int dst, input int length);
    frame_c frame;
    frame = new;
    frame.src = src;
    frame.dst = dst;
    frame.tdest = endpoint[dst];
    frame.bad = 0;
    frame.lost = 0;
    for (int w = 0; w < length; w++) begin
      frame.words.push_back('{data: {8{$urandom}}, keep: '1, last: w == length - 1, single: 1'b0,
                            error: 1'b0, peer: endpoint[dst]});
    end
    return frame;
  endfunction

  // Draw the frames each endpoint sends
  task automatic make_frames(input int count, input int bad_percent);
    for (int e = 0; e < Endpoints; e++) begin
      for (int n = 0; n < count; n++) begin
        frame_c frame;
        frame = new_frame(e, (e + 1 + ((window_size == 64) ? 0 : $urandom_range(1))) % Endpoints);
        if (chance(bad_percent) != 0) begin
          frame.bad = 1;
          frame.dst = -1;
          case ($urandom_range(
              4
          ))
            0: frame.tdest = '{node: 6'd5, port: PortLocal};  // under the region
            1: frame.tdest = '{node: 6'd0, port: PortNorth};  // leads to a router
            2: frame.tdest = '{node: 6'd13, port: PortLocal};  // no context
            3: frame.tdest = '{node: 6'd12, port: PortLocal};  // table entry invalid
            default: frame.tdest = '{node: 6'd40, port: PortLocal};  // outside the mesh
          endcase
          foreach (frame.words[w]) frame.words[w].peer = frame.tdest;
        end
        send_queue[e].push_back(frame);
      end
    end
  endtask

  // Drive the transmit ports
  always @(posedge clk) begin
    if (!rst_n) begin
      tx_valid <= '0;
    end else begin
      for (int e = 0; e < Endpoints; e++) begin
        if (side_reset[e]) begin
          // The endpoint side forgets its frame
          if (current_tx[e] != null && tx_index[e] > 0 && !current_tx[e].bad &&
              !current_tx[e].lost) begin
            current_tx[e].cut = 1;
            current_tx[e].accepted = tx_index[e];
          end else if (current_tx[e] != null && tx_index[e] == 0 && !current_tx[e].bad &&
                       !current_tx[e].lost) begin
            expected[e][current_tx[e].dst].pop_back();
            frames_expected--;
          end
          current_tx[e] = null;
          tx_valid[e] <= 1'b0;
          continue;
        end
        if (tx_valid[e] && tx_ready[e]) begin
          tx_index[e]++;
          last_progress = cycles;
          if (tx_index[e] == current_tx[e].words.size()) begin
            current_tx[e] = null;
          end
        end
        if (current_tx[e] == null && traffic_on && send_queue[e].size() > 0 &&
            !(send_queue[e][0].dst >= 0 && pause_pair[e][send_queue[e][0].dst])) begin
          current_tx[e] = send_queue[e].pop_front();
          current_tx[e].start_cycle = cycles;
          tx_index[e] = 0;
          if (current_tx[e].bad) begin
            bad_frames++;
          end else if (!current_tx[e].lost) begin
            expected[e][current_tx[e].dst].push_back(current_tx[e]);
            frames_expected++;
          end
        end
        if (current_tx[e] != null && (!tx_valid[e] || tx_ready[e])) begin
          tx_valid[e] <= (tx_gaps && chance(25) != 0) ? 1'b0 : 1'b1;
          tx_word[e]  <= current_tx[e].words[tx_index[e]];
        end else if (current_tx[e] == null) begin
          tx_valid[e] <= 1'b0;
        end
      end
    end
  end

  // Compare a finished receive frame with the next one of its flow
  task automatic finish_rx_frame(input int e);
    int src;
    frame_c frame;
    bit matched;
    src = rx_frame_src[e];
    while (1) begin
      if (expected[src][e].size() == 0) begin
        $display("ERROR %s: endpoint %0d got a frame from %0d that was never sent", test_name, e,
                 src);
        errors++;
        return;
      end
      frame   = expected[src][e][0];
      matched = 1;
      if (frame.cut) begin
        // A frame cut at its sender ends early with an empty error beat
        if (rx_frame[e].size() > frame.accepted + 1 || !rx_frame[e][$].error ||
            rx_frame[e][$].single ||
            rx_frame[e][$].keep != '0) begin
          matched = 0;
        end
        for (int w = 0; w + 1 < rx_frame[e].size() && matched; w++) begin
          if (!word_equal(rx_frame[e][w], frame.words[w])) matched = 0;
        end
      end else begin
        if (rx_frame[e].size() != frame.words.size()) matched = 0;
        for (int w = 0; w < rx_frame[e].size() && matched; w++) begin
          if (!word_equal(rx_frame[e][w], frame.words[w])) matched = 0;
        end
      end
      if (matched) break;
      // A frame cut at its sender before a whole packet left may vanish, and so may frames
      // that a receiver reset overlapped
      if (frame.cut || (allow_skip[e] && frame.start_cycle < reset_end[e])) begin
        void'(expected[src][e].pop_front());
        frames_skipped++;
        continue;
      end
      $display(
          "ERROR %s: endpoint %0d frame from %0d of %0d words does not match the next one sent (%0d words%s)",
          test_name, e, src, rx_frame[e].size(), frame.words.size(), frame.cut ? ", cut" : "");
      errors++;
      break;
    end
    void'(expected[src][e].pop_front());
    frames_delivered++;
    delivery_cycle.push_back(cycles);
    if (frame.cut) frames_cut++;
  endtask

  function automatic bit word_equal(cld_stream_word_t got, cld_stream_word_t want);
    if (got.keep != want.keep || got.last != want.last || got.single != want.single || got.error)
      return 0;
    for (int b = 0; b < WordBytes; b++) begin
      if (want.keep[b] && got.data[8*b+:8] != want.data[8*b+:8]) return 0;
    end
    return 1;
  endfunction

  // Watch the receive ports
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < Endpoints; e++) begin
        if (side_reset[e]) begin
          rx_frame[e].delete();
          rx_ready[e] <= 1'b0;
          if (rx_valid[e]) begin
            $display("ERROR %s: endpoint %0d offers a word while in reset", test_name, e);
            errors++;
          end
          continue;
        end
        if (rx_valid[e] && rx_ready[e]) begin
          int src;
          last_progress = cycles;
          src = endpoint_index(rx_word[e].peer);
          if (src < 0) begin
            $display("ERROR %s: endpoint %0d word from unknown source 0x%03h", test_name, e,
                     rx_word[e].peer);
            errors++;
          end else if (rx_frame[e].size() > 0 && src != rx_frame_src[e]) begin
            $display("ERROR %s: endpoint %0d frame from %0d interrupted by %0d", test_name, e,
                     rx_frame_src[e], src);
            errors++;
          end else begin
            rx_frame_src[e] = src;
            rx_frame[e].push_back(rx_word[e]);
            if (rx_word[e].last) begin
              finish_rx_frame(e);
              rx_frame[e].delete();
            end
          end
        end
        rx_ready[e] <= (rx_hold[e] || (rx_stall && chance(30) != 0)) ? 1'b0 : 1'b1;
      end
    end
  end

  // Link model: collect injected packets and return link credits
  always @(posedge clk) begin
    if (!rst_n) begin
      inj_credit <= '0;
    end else begin
      for (int e = 0; e < Endpoints; e++) begin
        inj_credit[e] <= '0;
        if (credit_due[e].size() > 0 && credit_due[e][0] <= cycles && !hold_inj_credits[e]) begin
          void'(credit_due[e].pop_front());
          inj_credit[e] <= '{valid: 1'b1, vc: credit_vc[e].pop_front(), report: '0};
        end
        if (inj_flit[e].valid) begin
          cld_flit_t flit;
          flit = inj_flit[e];
          credit_due[e].push_back(cycles + 1 + ((fixed_delay < 0) ? $urandom_range(2) : 1));
          if (flit.vc == VcReqExpress) express_flits[e]++;
          credit_vc[e].push_back(flit.vc);
          if (flit.head) begin
            cld_stream_header_t header;
            packet_c packet;
            header = cld_stream_header_t'(flit.payload[$bits(cld_stream_header_t)-1:0]);
            if (assembly[e][flit.vc] != null) begin
              $display("ERROR %s: endpoint %0d head inside a packet on VC %0d", test_name, e,
                       flit.vc);
              errors++;
            end
            packet = new;
            packet.src = e;
            packet.dst = endpoint_index(header.dst);
            packet.vc = flit.vc;
            if (packet.dst < 0 || header.src != endpoint[e]) begin
              $display("ERROR %s: endpoint %0d packet to 0x%03h from 0x%03h", test_name, e,
                       header.dst, header.src);
              errors++;
            end
            if (header.pkt_type == PktStreamData) begin
              data_packets++;
              // Only the rest of a frame already on its way in its own flow may start while
              // draining, as packets of other flows may pass it
              if (packet.dst >= 0) begin
                if (cfg_req.drain && drain_cycles >= 2 && !sending_frame[e][packet.dst])
                  data_heads_in_drain++;
                sending_frame[e][packet.dst] = !header.frame_last;
              end else if (cfg_req.drain && drain_cycles >= 2) begin
                data_heads_in_drain++;
              end
              if (packet.dst >= 0 &&
                  flit.vc != (express_flow[e][packet.dst] ? VcReqExpress : VcReqAdaptive)) begin
                $display("ERROR %s: data packet on VC %0d", test_name, flit.vc);
                errors++;
              end
              if (packet.dst == 1 && header.frame_abort) refused_aborts++;
              if (packet.dst >= 0) begin
                flow_packets[e][packet.dst]++;
                outstanding[e][packet.dst]++;
                if (outstanding[e][packet.dst] > window_size) begin
                  $display("ERROR %s: flow %0d to %0d has %0d packets unacknowledged", test_name,
                           e, packet.dst, outstanding[e][packet.dst]);
                  errors++;
                end
              end
            end else if (header.pkt_type == PktStreamCredit) begin
              credit_packets++;
              if (packet.dst >= 0 && refused_pair[packet.dst][e]) begin
                refused_out[e] += int'(header.credits);
              end
              if (flit.vc != VcRspAdaptive || !flit.tail) begin
                $display("ERROR %s: credit packet on VC %0d", test_name, flit.vc);
                errors++;
              end
            end
            assembly[e][flit.vc] = packet;
          end
          if (assembly[e][flit.vc] == null) begin
            $display("ERROR %s: endpoint %0d body flit outside a packet", test_name, e);
            errors++;
          end else begin
            assembly[e][flit.vc].flits.push_back(flit);
            if (flit.tail) begin
              packet_c packet;
              packet = assembly[e][flit.vc];
              assembly[e][flit.vc] = null;
              packet.due = (fixed_delay < 0) ? cycles + 2 + $urandom_range(max_delay) :
                  cycles + fixed_delay;
              // Adaptive packets may fall back to the escape channel on the way
              if (fixed_delay < 0 && chance(
                      30
                  ) != 0 && (packet.vc == VcReqAdaptive || packet.vc == VcRspAdaptive)) begin
                packet.vc = packet.vc - 1'b1;
              end
              if (packet.dst >= 0) begin
                pool[packet.dst].push_back(packet);
                packets_in_network++;
              end
            end
          end
        end
      end
    end
  end

  // Link model: deliver packets in any order, interleaving VCs
  always @(posedge clk) begin
    if (!rst_n) begin
      ej_flit <= '0;
    end else begin
      for (int e = 0; e < Endpoints; e++) begin
        int choices[$];
        choices.delete();
        ej_flit[e] <= '0;
        if (ej_credit[e].valid) begin
          ej_credits[e][ej_credit[e].vc]++;
          if (ej_credits[e][ej_credit[e].vc] > VcDepth) begin
            $display("ERROR %s: endpoint %0d returned too many ejection credits", test_name, e);
            errors++;
          end
        end
        for (int v = 0; v < Vcs; v++) begin
          if (delivering[e][v] == null) begin
            int ready[$];
            bit [Endpoints-1:0] pair_seen;
            ready.delete();
            // A pair with a budget delivers only its oldest packet, and only while budget is left
            pair_seen = '0;
            for (int p = 0; p < pool[e].size(); p++) begin
              int src;
              src = pool[e][p].src;
              if (pair_budget[src][e] >= 0) begin
                if (pair_seen[src] || pair_budget[src][e] == 0) continue;
                pair_seen[src] = 1'b1;
              end
              if (pool[e][p].vc == cld_vc_t'(v) && pool[e][p].due <= cycles) ready.push_back(p);
            end
            if (ready.size() > 0) begin
              int pick;
              pick = ready[$urandom_range(ready.size()-1)];
              delivering[e][v] = pool[e][pick];
              deliver_index[e][v] = 0;
              pool[e].delete(pick);
              if (pair_budget[delivering[e][v].src][e] > 0) pair_budget[delivering[e][v].src][e]--;
            end
          end
          if (delivering[e][v] != null && ej_credits[e][v] > 0) choices.push_back(v);
        end
        if (choices.size() > 0) begin
          int v;
          cld_flit_t flit;
          v = choices[$urandom_range(choices.size()-1)];
          flit = delivering[e][v].flits[deliver_index[e][v]];
          flit.vc = cld_vc_t'(v);
          ej_flit[e] <= flit;
          ej_credits[e][v]--;
          deliver_index[e][v]++;
          if (flit.head && v < VcRspEscape) begin
            heads_delivered[delivering[e][v].src][e]++;
            data_head_cycle[e] = cycles;
            if (refused_pair[delivering[e][v].src][e]) refused_in[e]++;
          end
          if (flit.head && v >= VcRspEscape) begin
            cld_stream_header_t header;
            header = cld_stream_header_t'(flit.payload[$bits(cld_stream_header_t)-1:0]);
            outstanding[e][delivering[e][v].src] -= int'(header.credits);
            if (outstanding[e][delivering[e][v].src] < 0) begin
              $display("ERROR %s: endpoint %0d got more credits than it used", test_name, e);
              errors++;
            end
          end
          if (deliver_index[e][v] == delivering[e][v].flits.size()) begin
            delivering[e][v] = null;
            packets_in_network--;
          end
        end
      end
    end
  end

  // Count packets that receivers dropped as unknown or outside the window
  int packet_discards = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      packet_discards <= packet_discards + int'(gen_dut[0].dut.packet_discard) +
          int'(gen_dut[1].dut.packet_discard) + int'(gen_dut[2].dut.packet_discard);
    end
  end

  // Count window writes that meet a load of the same flow
  int window_load_hits = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      window_load_hits <= window_load_hits +
          $countones(gen_dut[0].dut.u_rx.flow_load_window_i & gen_dut[0].dut.u_rx.advance) +
          $countones(gen_dut[1].dut.u_rx.flow_load_window_i & gen_dut[1].dut.u_rx.advance) +
          $countones(gen_dut[2].dut.u_rx.flow_load_window_i & gen_dut[2].dut.u_rx.advance);
    end
  end

  // Check that no receiver reports idle before it has sent the credit of every refused packet
  // A head counts three cycles after it is driven, once the receiver's registered idle can show
  // it. The credit counts when its flit leaves, which is at least two cycles after that.
  int refused_lag[3][Endpoints];
  always @(posedge clk) begin
    for (int e = 0; e < Endpoints; e++) begin
      if (rst_n && idle[e] && refused_lag[2][e] != refused_out[e]) begin
        if (idle_early < 5) begin
          $display("ERROR %s: endpoint %0d idle with %0d refused packets not yet credited",
                   test_name, e, refused_lag[2][e] - refused_out[e]);
        end
        idle_early++;
        errors++;
      end
      refused_lag[2][e] = refused_lag[1][e];
      refused_lag[1][e] = refused_lag[0][e];
      refused_lag[0][e] = refused_in[e];
    end
  end

  // Count unroutable reports and cycles
  always @(posedge clk) begin
    cycles <= cycles + 1;
    drain_cycles <= cfg_req.drain ? drain_cycles + 1 : 0;
    for (int e = 0; e < Endpoints; e++) begin
      if (rst_n && unroute[e].valid) begin
        unroute_pulses++;
        if (unroute[e].node != endpoint[e].node) begin
          $display("ERROR %s: unroutable report names node %0d", test_name, unroute[e].node);
          errors++;
        end
      end
      if (rst_n && irq[e]) begin
        $display("ERROR %s: interrupt raised", test_name);
        errors++;
      end
    end
  end

  function automatic bit network_empty();
    if (packets_in_network != 0) return 0;
    for (int e = 0; e < Endpoints; e++) begin
      for (int v = 0; v < Vcs; v++) begin
        if (assembly[e][v] != null || delivering[e][v] != null) return 0;
      end
    end
    return 1;
  endfunction

  // Wait until every good frame sent so far has arrived
  task automatic wait_delivered();
    last_progress = cycles;
    while (1) begin
      bit busy;
      @(posedge clk);
      busy = 0;
      for (int e = 0; e < Endpoints; e++) begin
        if (send_queue[e].size() > 0 || current_tx[e] != null) busy = 1;
        for (int d = 0; d < Endpoints; d++) begin
          if (expected[e][d].size() > 0) busy = 1;
        end
      end
      if (!busy) break;
      if (cycles - last_progress > StallLimit || cycles > CycleLimit) begin
        $display("ERROR %s: no progress, %0d frames sent, %0d delivered", test_name,
                 frames_expected, frames_delivered);
        for (int e = 0; e < Endpoints; e++) begin
          for (int d = 0; d < Endpoints; d++) begin
            if (expected[e][d].size() > 0) begin
              $display("  flow %0d to %0d: %0d frames missing, %0d unacknowledged", e, d,
                       expected[e][d].size(), outstanding[e][d]);
            end
          end
        end
        errors++;
        break;
      end
    end
  endtask

  // Set DRAIN and wait for every endpoint to report idle
  task automatic drain_and_check(input bit expect_idle = 1);
    longint start;
    cfg_req.drain <= 1'b1;
    start = cycles;
    while (!(&idle) && cycles - start < StallLimit) @(posedge clk);
    if (expect_idle && !(&idle)) begin
      $display("ERROR %s: endpoints not idle %0d cycles after DRAIN (idle %b)", test_name,
               cycles - start, idle);
      errors++;
    end
    if (expect_idle && (&idle) && !network_empty()) begin
      $display("ERROR %s: idle with packets still in the network", test_name);
      errors++;
    end
    if (expect_idle) begin
      for (int e = 0; e < Endpoints; e++) begin
        for (int d = 0; d < Endpoints; d++) begin
          if (outstanding[e][d] != 0) begin
            $display("ERROR %s: idle with flow %0d to %0d unacknowledged", test_name, e, d);
            errors++;
          end
        end
      end
    end
    $display("[%0d] %s: drained after %0d cycles", cycles, test_name, cycles - start);
  endtask

  // Forget everything the network held, as a network reset does
  task automatic reset_model();
    for (int e = 0; e < Endpoints; e++) begin
      current_tx[e] = null;
      rx_frame[e].delete();
      pool[e].delete();
      credit_due[e].delete();
      credit_vc[e].delete();
      for (int d = 0; d < Endpoints; d++) begin
        sending_frame[e][d] = 0;
        expected[e][d].delete();
        outstanding[e][d] = 0;
      end
      for (int v = 0; v < Vcs; v++) begin
        assembly[e][v]   = null;
        delivering[e][v] = null;
        ej_credits[e][v] = VcDepth;
      end
    end
    packets_in_network = 0;
  endtask

  // Register checks
  task automatic run_regs();
    logic [31:0] rdata;
    bit ack;
    bit err;
    check_read(0, OffsetStreamCtrl, 32'h0);
    check_read(0, OffsetStreamBucketRate, 32'd13);
    check_read(2, OffsetStreamBucketDepth, 32'd4);
    check_read(1, OffsetStreamStatus, 32'h0);
    check_read(1, OffsetStreamTxFlow + 8'h1c, 32'h0);
    check_read(2, OffsetStreamRxWindow + 8'h38, 32'h0);

    // Refuse illegal windows and keep the old value
    cfg_write(0, OffsetStreamTxFlow, 32'h0010_800f);
    check_read(0, OffsetStreamTxFlow, 32'h0010_800f);
    for (int k = 0; k < 5; k++) begin
      int bad_value[5] = '{3, 5, 65, 127, 96};
      cfg_write(0, OffsetStreamTxFlow, {9'b0, 7'(bad_value[k]), 16'h0001}, 1);
    end
    check_read(0, OffsetStreamTxFlow, 32'h0010_800f);
    cfg_write(0, OffsetStreamTxFlow + 8'h04, 32'h0040_0004);
    cfg_write(0, OffsetStreamTxFlow + 8'h04, 32'h0001_0004);
    check_read(0, OffsetStreamTxFlow + 8'h04, 32'h0001_0004);
    cfg_write(0, OffsetStreamTxFlow + 8'h08, 32'h0000_0004);
    cfg_write(0, OffsetStreamRxWindow, 32'h0000_0000, 1);
    cfg_write(0, OffsetStreamRxWindow, 32'h0003_0000, 1);
    cfg_write(0, OffsetStreamRxWindow, 32'h0040_0001, 1);
    cfg_write(0, OffsetStreamRxWindow, 32'h0020_0021, 1);
    cfg_write(0, OffsetStreamRxWindow, 32'h0020_0020);
    check_read(0, OffsetStreamRxWindow, 32'h0020_0020);
    cfg_write(0, OffsetStreamRxWindow + 8'h08, 32'h0040_0000);
    cfg_write(0, OffsetStreamRxWindow + 8'h10, 32'h0001_003f);
    check_read(0, OffsetStreamRxWindow + 8'h10, 32'h0001_003f);
    cfg_write(0, OffsetStreamRxFlow + 8'h38, 32'h00a5_8123);
    check_read(0, OffsetStreamRxFlow + 8'h38, 32'h00a5_8123);
    cfg_write(1, OffsetStreamCtrl, 32'hffff_ffff);
    check_read(1, OffsetStreamCtrl, 32'h1);
    cfg_write(1, OffsetStreamBucketRate, 32'h0000_01ff);
    check_read(1, OffsetStreamBucketRate, 32'hff);

    // Answer nothing outside the listed offsets and the own block
    for (int k = 0; k < 6; k++) begin
      logic [7:0] offsets[6] = '{8'h10, 8'h3c, 8'h60, 8'hc0, 8'hfc, 8'h02};
      cfg_access(2, 0, offsets[k], '0, rdata, ack, err);
      if (ack) begin
        $display("ERROR %s: offset 0x%02h answered", test_name, offsets[k]);
        errors++;
      end
    end
    cfg_req.valid  <= 1'b1;
    cfg_req.write  <= 1'b0;
    cfg_req.node   <= 6'd0;
    cfg_req.offset <= 12'h800;
    @(posedge clk);
    cfg_req.valid <= 1'b0;
    @(posedge clk);
    if (cfg_rsp[0].ack || cfg_rsp[1].ack || cfg_rsp[2].ack) begin
      $display("ERROR %s: another port's block answered", test_name);
      errors++;
    end
  endtask

  // Track the refused-source queue of endpoint 1
  always @(posedge clk) begin
    if (rst_n && int'(gen_dut[1].dut.u_rx.u_refused_fifo.level_o) > refused_level_max) begin
      refused_level_max = int'(gen_dut[1].dut.u_rx.u_refused_fifo.level_o);
    end
  end

  // Make endpoint 1 refuse the packets of endpoint 0, and in the burst test of endpoint 2
  // Expected sequence number 200 stays out of reach in runs of up to 60 frames per endpoint,
  // which send at most 180 packets on one flow.
  task automatic refuse_setup();
    refused_pair[0][1] = 1;
    if (test_name == "refuse_burst") refused_pair[2][1] = 1;
    case (test_name)
      "discard", "refuse_drain": begin
        cfg_write(1, OffsetStreamRxFlow, {16'b0, 1'b0, 6'b0, 9'(endpoint[0])});
      end
      "refuse_window": begin
        cfg_write(1, OffsetStreamRxFlow, {8'b0, 8'd200, 1'b1, 6'b0, 9'(endpoint[0])});
      end
      default: begin
        cfg_write(1, OffsetStreamRxFlow, {16'b0, 1'b0, 6'b0, 9'(endpoint[0])});
        cfg_write(1, OffsetStreamRxFlow + 8'h08, {8'b0, 8'd200, 1'b1, 6'b0, 9'(endpoint[2])});
        cfg_write(2, OffsetStreamTxFlow + 8'h04, {
                  8'b0, 1'b0, 7'(window_size), 1'b1, 6'b0, 9'(endpoint[1])});
        cfg_write(2, OffsetStreamCtrl, 32'h1);
        cfg_write(2, OffsetStreamBucketRate, 32'd255);
        express_flow[2][1] = 1;
        send_queue[1].delete();
        hold_inj_credits[1] = 1;
      end
    endcase
    for (int e = 0; e < Endpoints; e++) begin
      foreach (send_queue[e][n]) begin
        if (send_queue[e][n].dst == 1 && (e == 0 || test_name == "refuse_burst")) begin
          send_queue[e][n].lost = 1;
        end
      end
    end
  endtask

  // Hold the credit packets of endpoint 1 until its refused queue fills, then reset endpoint 0
  task automatic refuse_burst();
    longint start;
    start = cycles;
    while (refused_level_max < 3 * VcDepth && cycles - start < 5000) @(posedge clk);
    $display("[%0d] %s: refused queue at %0d entries, credit packets released", cycles, test_name,
             refused_level_max);
    hold_inj_credits[1] = 0;

    // Reset endpoint 0 inside a frame to endpoint 1, so that its abort packet is refused too
    repeat ($urandom_range(100)) @(posedge clk);
    start = cycles;
    while (!(current_tx[0] != null && current_tx[0].dst == 1 && tx_index[0] > 0) &&
           cycles - start < 5000) begin
      @(posedge clk);
    end
    $display("[%0d] %s: endpoint 0 side reset", cycles, test_name);
    side_reset[0] <= 1'b1;
    allow_skip[0] = 1;
    repeat (1 + $urandom_range(30)) @(posedge clk);
    side_reset[0] <= 1'b0;
    reset_end[0] = cycles + 1;
  endtask

  // Check the refusals, repair the setting and send again
  task automatic refuse_check();
    logic [31:0] status;
    logic [31:0] flow;
    int refused;
    int discards_before;
    int delivered_before;
    refused = flow_packets[0][1] + ((test_name == "refuse_burst") ? flow_packets[2][1] : 0);
    $display("[%0d] %s: %0d packets refused, %0d counted by the receiver, %0d aborts", cycles,
             test_name, refused, packet_discards, refused_aborts);
    if (packet_discards != refused || refused == 0) begin
      $display("ERROR %s: %0d packets refused, %0d sent to the refusing receiver", test_name,
               packet_discards, refused);
      errors++;
    end
    if (test_name == "refuse_burst" && refused_aborts == 0) begin
      $display("ERROR %s: no abort packet reached the refusing receiver", test_name);
      errors++;
    end
    if (test_name == "refuse_burst" && refused_level_max != 3 * VcDepth) begin
      $display("ERROR %s: refused queue reached %0d entries, expected %0d", test_name,
               refused_level_max, 3 * VcDepth);
      errors++;
    end
    cfg_read(1, OffsetStreamStatus, status);
    if (status !== 32'h2) begin
      $display("ERROR %s: SSTATUS of endpoint 1 reads 0x%0h, expected 0x2", test_name, status);
      errors++;
    end
    cfg_write(1, OffsetStreamStatus, 32'h2);
    check_read(1, OffsetStreamStatus, 32'h0);
    if (test_name == "refuse_burst") return;

    // Repair the receive context and send good frames on the same flow
    refused_pair[0][1] = 0;
    if (test_name != "refuse_window") begin
      cfg_write(1, OffsetStreamRxFlow, {16'b0, 1'b1, 6'b0, 9'(endpoint[0])});
      cfg_write(0, OffsetStreamTxFlow, {8'b0, 1'b0, 7'(window_size), 7'b0, 9'(endpoint[1])});
    end else begin
      cfg_read(0, OffsetStreamTxFlow, flow);
      cfg_write(1, OffsetStreamRxFlow, {8'b0, flow[31:24], 1'b1, 6'b0, 9'(endpoint[0])});
    end
    discards_before  = packet_discards;
    delivered_before = frames_delivered;
    for (int n = 0; n < 40; n++) send_queue[0].push_back(new_frame(0, 1));
    $display("[%0d] %s: receive context repaired, 40 frames sent again", cycles, test_name);
    cfg_req.drain <= 1'b0;
    wait_delivered();
    drain_and_check();
    if (packet_discards != discards_before || frames_delivered != delivered_before + 40) begin
      $display("ERROR %s: after the repair %0d of 40 frames delivered, %0d packets refused",
               test_name, frames_delivered - delivered_before, packet_discards - discards_before);
      errors++;
    end
  endtask

  // Write the window of an idle flow while other flows run into its endpoint
  // A data head of any flow that reaches the endpoint in the write's cycle refuses it, so retry
  // a refused write, but only when such a head arrived within the last few cycles.
  task automatic move_idle_window(input int e, input logic [31:0] window);
    logic [31:0] rdata;
    bit ack;
    bit err;
    for (int attempt = 0; attempt < 16; attempt++) begin
      cfg_access(e, 1, OffsetStreamRxWindow, window, rdata, ack, err);
      if (ack && !err) return;
      if (!ack || cycles - data_head_cycle[e] > 4) begin
        $display("ERROR %s: window write to idle flow at endpoint %0d refused, ack %0b err %0b",
                 test_name, e, ack, err);
        errors++;
        return;
      end
      $display("[%0d] %s: window write refused beside an arriving data head, retried", cycles,
               test_name);
    end
    $display("ERROR %s: window write to idle flow at endpoint %0d refused 16 times", test_name, e);
    errors++;
  endtask

  // Move the receive window of flow 0 to 1 four times while the other flows run
  task automatic move_window();
    int bases[4] = '{16, 0, 48, 0};
    int sizes[4] = '{16, 32, 16, 16};
    logic [31:0] old_window;
    longint start;
    int arrived;
    for (int k = 0; k < 4; k++) begin
      repeat (200 + $urandom_range(200)) @(posedge clk);

      // Hold the receive port until four more packets of the flow have arrived. At most three
      // words leave, so at least one packet is still in the receiver.
      rx_hold[1] = 1;
      arrived = heads_delivered[0][1];
      start = cycles;
      while (heads_delivered[0][1] < arrived + 4 && cycles - start < 5000) @(posedge clk);
      if (heads_delivered[0][1] < arrived + 4) begin
        $display("ERROR %s: flow 0 to 1 delivered no packets while its receiver was held",
                 test_name);
        errors++;
      end
      cfg_read(1, OffsetStreamRxWindow, old_window);
      $display("[%0d] %s: window 0x%08h of a flow with packets waiting written to base %0d size %0d",
               cycles, test_name, old_window, bases[k], sizes[k]);
      cfg_write(1, OffsetStreamRxWindow, {9'b0, 7'(sizes[k]), 10'b0, 6'(bases[k])}, 1);
      check_read(1, OffsetStreamRxWindow, old_window);

      // Stop the flow at the sender, let the receiver empty and move the window
      pause_pair[0][1] = 1;
      rx_hold[1] = 0;
      start = cycles;
      while ((expected[0][1].size() != 0 || outstanding[0][1] != 0) && cycles - start < 5000) begin
        @(posedge clk);
      end
      move_idle_window(1, {9'b0, 7'(sizes[k]), 10'b0, 6'(bases[k])});
      check_read(1, OffsetStreamRxWindow, {9'b0, 7'(sizes[k]), 10'b0, 6'(bases[k])});
      $display("[%0d] %s: flow idle, window moved, %0d packets sent on it so far", cycles,
               test_name, flow_packets[0][1]);
      pause_pair[0][1] = 0;
    end
  endtask

  // Reset a receiver inside a frame whose remaining packets arrive only after the reset
  task automatic cut_receive();
    longint start;
    pair_budget[0][1] = 1;
    send_queue[0].push_back(fixed_frame(0, 1, 3 * WordsPerBlock));
    start = cycles;
    while (rx_frame[1].size() < WordsPerBlock && cycles - start < 5000) @(posedge clk);
    if (rx_frame[1].size() < WordsPerBlock) begin
      $display("ERROR %s: first packet of the frame never reached the receive port", test_name);
      errors++;
    end
    repeat (5) @(posedge clk);
    $display("[%0d] %s: endpoint 1 side reset after %0d words of a three-packet frame", cycles,
             test_name, rx_frame[1].size());
    side_reset[1] <= 1'b1;
    allow_skip[1] = 1;
    repeat (10) @(posedge clk);
    side_reset[1] <= 1'b0;
    reset_end[1] = cycles + 1;
    repeat (20) @(posedge clk);
    $display("[%0d] %s: remaining packets released, ten frames follow", cycles, test_name);
    pair_budget[0][1] = -1;
    for (int n = 0; n < 10; n++) send_queue[0].push_back(new_frame(0, 1));
  endtask

  // Main sequence
  initial begin
    int bad_percent;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("window=%d", window_size));
    void'($value$plusargs("frames=%d", frames_per_endpoint));
    void'($value$plusargs("delay=%d", max_delay));
    void'($urandom(seed));
    bad_percent = 0;
    if (test_name == "express") express_flows = 1;
    if (test_name == "bad_tdest") bad_percent = 20;
    refusing = test_name inside {"discard", "refuse_window", "refuse_burst", "refuse_drain"};

    tx_valid = '0;
    tx_word = '0;
    rx_ready = '0;
    side_reset = '0;
    inj_credit = '0;
    ej_flit = '0;
    cfg_req = '0;
    cfg_req.drain = 1'b1;
    for (int e = 0; e < Endpoints; e++) begin
      dest_valid[e] = '1;
      dest_valid[e][12] = 1'b0;
      express_flits[e] = 0;
      current_tx[e] = null;
      allow_skip[e] = 0;
      reset_end[e] = 0;
      for (int v = 0; v < Vcs; v++) begin
        ej_credits[e][v] = VcDepth;
        assembly[e][v]   = null;
        delivering[e][v] = null;
      end
      hold_inj_credits[e] = 0;
      rx_hold[e] = 0;
      refused_in[e] = 0;
      refused_out[e] = 0;
      for (int d = 0; d < Endpoints; d++) begin
        outstanding[e][d]  = 0;
        flow_packets[e][d] = 0;
        express_flow[e][d] = 0;
        pause_pair[e][d] = 0;
        pair_budget[e][d] = -1;
        refused_pair[e][d] = 0;
        heads_delivered[e][d] = 0;
      end
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("[%0d] %s: seed %0d, out of reset", cycles, test_name, seed);

    if (test_name == "regs") begin
      run_regs();
    end else begin
      setup_flows(window_size);
      if (express_flows) begin
        for (int e = 0; e < Endpoints; e++) begin
          cfg_write(e, OffsetStreamCtrl, 32'h1);
          cfg_write(e, OffsetStreamBucketRate, 32'd128);
        end
      end
      make_frames(frames_per_endpoint, bad_percent);
      if (test_name == "bandwidth") begin
        // One flow of back-to-back 128-byte frames with a fixed six-hop latency each way
        fixed_delay = 22;
        tx_gaps = 0;
        rx_stall = 0;
        for (int e = 0; e < Endpoints; e++) send_queue[e].delete();
        for (int n = 0; n < frames_per_endpoint; n++) begin
          frame_c frame;
          frame = new;
          frame.src = 0;
          frame.dst = 1;
          frame.tdest = endpoint[1];
          for (int w = 0; w < WordsPerBlock; w++) begin
            frame.words.push_back('{data: {8{$urandom}}, keep: '1, last: w == WordsPerBlock - 1,
                                  single: 1'b0, error: 1'b0, peer: endpoint[1]});
          end
          send_queue[0].push_back(frame);
        end
      end
      if (test_name inside {"cut_receive", "refuse_drain"}) begin
        for (int e = 0; e < Endpoints; e++) send_queue[e].delete();
      end
      if (test_name == "refuse_drain") begin
        // One long frame that the receiver refuses packet by packet, most of it under DRAIN
        send_queue[0].push_back(fixed_frame(0, 1, 16 * WordsPerBlock));
        send_queue[0][0].lost = 1;
      end
      if (refusing) begin
        refuse_setup();
      end
      $display("[%0d] %s: flows set up, window %0d, %0d frames per endpoint", cycles, test_name,
               window_size, frames_per_endpoint);
      cfg_req.drain <= 1'b0;
      traffic_on = 1;
      express_start = cycles;

      case (test_name)
        "drain", "drain_reset": begin
          repeat (3) begin
            repeat (300 + $urandom_range(300)) @(posedge clk);
            $display("[%0d] %s: DRAIN set in mid-traffic", cycles, test_name);
            if (test_name == "drain_reset") begin
              // Reset a tile side while the network drains
              int target;
              cfg_req.drain <= 1'b1;
              repeat ($urandom_range(20)) @(posedge clk);
              target = $urandom_range(1);
              $display("[%0d] %s: endpoint %0d side reset", cycles, test_name, target);
              side_reset[target] <= 1'b1;
              allow_skip[target] = 1;
              repeat (1 + $urandom_range(30)) @(posedge clk);
              side_reset[target] <= 1'b0;
              reset_end[target] = cycles + 1;
            end
            drain_and_check();
            repeat ($urandom_range(50)) @(posedge clk);
            cfg_req.drain <= 1'b0;
          end
        end
        "net_reset": begin
          repeat (3) begin
            repeat (200 + $urandom_range(400)) @(posedge clk);
            $display("[%0d] %s: network reset in mid-traffic", cycles, test_name);
            rst_n <= 1'b0;
            cfg_req.drain <= 1'b1;
            @(posedge clk);
            reset_model();
            repeat (2) @(posedge clk);
            rst_n <= 1'b1;
            // Access the registers and offer a frame in the first cycle after the reset
            check_read(2, OffsetStreamTxFlow, 32'h0);
            setup_flows(window_size);
            cfg_req.drain <= 1'b0;
          end
        end
        "side_reset": begin
          repeat (8) begin
            int target;
            repeat (100 + $urandom_range(300)) @(posedge clk);
            target = $urandom_range(1);
            $display("[%0d] %s: endpoint %0d side reset", cycles, test_name, target);
            side_reset[target] <= 1'b1;
            allow_skip[target] = 1;
            repeat (1 + $urandom_range(30)) @(posedge clk);
            side_reset[target] <= 1'b0;
            reset_end[target] = cycles + 1;
          end
        end
        "move_window": move_window();
        "cut_receive": cut_receive();
        "refuse_drain": begin
          longint start;
          start = cycles;
          while (refused_in[1] == 0 && cycles - start < 5000) @(posedge clk);
          cfg_req.drain <= 1'b1;
          $display("[%0d] %s: DRAIN set after the first refused packet", cycles, test_name);
        end
        "rewindow": begin
          // Write every receive window again with its own value while packets are read out
          repeat (60) begin
            repeat ($urandom_range(20)) @(posedge clk);
            for (int e = 0; e < Endpoints; e++) begin
              for (int f = 0; f < 2; f++) begin
                cfg_write(e, OffsetStreamRxWindow + 8'(8 * f), {
                          9'b0, 7'(window_size), 10'b0, 6'(f * 32)});
              end
            end
          end
          $display("[%0d] %s: receive windows written 360 times, %0d of them with a load",
                   cycles, test_name, window_load_hits);
          if (window_load_hits == 0) begin
            $display("ERROR %s: no window write met a load of its flow", test_name);
            errors++;
          end
        end
        default: ;
      endcase

      if (test_name == "refuse_burst") begin
        refuse_burst();
      end
      wait_delivered();
      drain_and_check();
      if (refusing) begin
        refuse_check();
      end

      if (test_name == "bad_tdest") begin
        logic [31:0] status;
        if (unroute_pulses != bad_frames) begin
          $display("ERROR %s: %0d unroutable reports for %0d bad frames", test_name,
                   unroute_pulses, bad_frames);
          errors++;
        end
        for (int e = 0; e < Endpoints; e++) begin
          cfg_read(e, OffsetStreamStatus, status);
          if (status[0] !== 1'b1) begin
            $display("ERROR %s: SSTATUS[0] of endpoint %0d not set", test_name, e);
            errors++;
          end
          cfg_write(e, OffsetStreamStatus, 32'h1);
          check_read(e, OffsetStreamStatus, 32'h0);
        end
      end else if (unroute_pulses != 0) begin
        $display("ERROR %s: %0d unexpected unroutable reports", test_name, unroute_pulses);
        errors++;
      end
      if (express_flows) begin
        // The bucket adds half a flit per cycle and starts full with four flits
        for (int e = 0; e < Endpoints; e++) begin
          if (express_flits[e] > (cycles - express_start) / 2 + 5) begin
            $display("ERROR %s: endpoint %0d sent %0d express flits in %0d cycles", test_name, e,
                     express_flits[e], cycles - express_start);
            errors++;
          end
          $display("[%0d] %s: endpoint %0d sent %0d express flits in %0d cycles", cycles,
                   test_name, e, express_flits[e], cycles - express_start);
        end
      end
      if (!refusing && packet_discards != 0) begin
        $display("ERROR %s: receivers dropped %0d packets", test_name, packet_discards);
        errors++;
      end
      if (test_name == "cut_receive" && frames_skipped != 1) begin
        $display("ERROR %s: %0d frames dropped by the reset, expected the cut one", test_name,
                 frames_skipped);
        errors++;
      end
      if (refusing) begin
        $display("[%0d] %s: %0d refused packets, %0d credited, idle %0d times too early",
                 cycles, test_name, refused_in[1], refused_out[1], idle_early);
      end
      if (data_heads_in_drain != 0) begin
        $display("ERROR %s: %0d data packets started while draining", test_name,
                 data_heads_in_drain);
        errors++;
      end
      $display(
          "[%0d] %s: %0d frames delivered (%0d cut, %0d dropped by reset), %0d bad, %0d data and %0d credit packets",
          cycles, test_name, frames_delivered, frames_cut, frames_skipped, bad_frames,
          data_packets, credit_packets);
      if (test_name == "bandwidth") begin
        int  first;
        int  last;
        real rate;
        first = frames_delivered / 4;
        last  = frames_delivered - 1;
        rate  = real'(last - first) / real'(delivery_cycle[last] - delivery_cycle[first]);
        $display(
            "[%0d] %s: %0.3f frames of 128 bytes per cycle (%0.2f cycles per frame), target 1/6.4",
            cycles, test_name, rate, 1.0 / rate);
        if (rate < 1.0 / 6.4) begin
          $display("ERROR %s: below one frame per 6.4 cycles", test_name);
          errors++;
        end
      end
      if (frames_delivered == 0) begin
        $display("ERROR %s: nothing delivered", test_name);
        errors++;
      end
    end

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  // Give up on a hang
  always @(posedge clk) begin
    if (cycles > CycleLimit) begin
      $display("FAIL %s: cycle limit reached", test_name);
      $finish;
    end
  end

endmodule
