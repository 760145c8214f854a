// Input unit proof harness

module cld_input_unit_formal
  import cld_pkg::*;
#(
    parameter int unsigned PAYLOAD_WIDTH = cld_pkg::EndpointWidth
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Free choices of the upstream sender
    input logic                     send_i,
    input cld_vc_t                  send_vc_i,
    input logic                     send_tail_i,
    input cld_route_t               send_route_i,
    input logic [PAYLOAD_WIDTH-1:0] send_payload_i,
    input logic                     mark_i,

    // Straps, held constant
    input logic                report_enable_i,
    input logic [NumPorts-1:0] region_port_i,

    // Free choices of stage 1
    input logic                    pop_i,
    input cld_vc_t                 pop_vc_i,
    input logic                    alloc_i,
    input cld_port_t               alloc_port_i,
    input cld_vc_t                 alloc_vc_i,
    input logic       [NumVcs-1:0] wait_i
);

  localparam int unsigned LevelWidth = $clog2(VcDepth + 1);
  localparam int unsigned SlotWidth = $clog2(VcDepth);

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [PAYLOAD_WIDTH-1:0] payload;
  } narrow_flit_t;

  narrow_flit_t                                  flit;
  cld_credit_t                                   credit;
  logic         [NumVcs-1:0]                     front_valid;
  cld_front_t   [NumVcs-1:0]                     front;
  logic         [NumVcs-1:0]                     active;
  logic         [NumVcs-1:0]                     sink;
  cld_port_t    [NumVcs-1:0]                     out_port;
  cld_vc_t      [NumVcs-1:0]                     out_vc;
  logic         [NumVcs-1:0][PatienceWidth-1:0]  wait_count;
  logic         [NumVcs-1:0]                     pop;
  logic         [NumVcs-1:0]                     alloc;
  narrow_flit_t                                  read_flit;
  logic                                          bad_vc;
  cld_endpoint_t                                 bad_vc_dst;
  logic                                          idle;

  // Upstream credits and open packets, and flits not yet popped
  logic         [NumVcs-1:0][   LevelWidth-1:0]  up_level_q;
  logic         [NumVcs-1:0]                     up_open_q;
  logic         [NumVcs-1:0][              2:0]  up_flits_q;
  logic         [NumVcs-1:0][   LevelWidth-1:0]  held_q;
  logic                                          popped_q;
  cld_vc_t                                       popped_vc_q;
  logic                                          bad_sent_q;

  // Tracked flit
  logic                                          track_on_q;
  logic                                          track_popped_q;
  cld_vc_t                                       track_vc_q;
  narrow_flit_t                                  track_flit_q;
  logic         [   LevelWidth-1:0]              track_ahead_q;
  logic                                          track_start;
  logic         [   LevelWidth-1:0]              track_ahead_d;

  // Unit state read by the invariants
  narrow_flit_t                                  view_in;
  logic         [NumVcs-1:0]                     view_in_here;
  logic                                          view_in_valid;
  cld_vc_t                                       view_in_vc;
  logic         [NumVcs-1:0][   LevelWidth-1:0]  view_level;
  logic         [NumVcs-1:0][      VcDepth-1:0]  view_read_slot;
  logic         [NumVcs-1:0][      VcDepth-1:0]  view_write_slot;
  narrow_flit_t [NumVcs-1:0][      VcDepth-1:0]  view_storage;
  logic         [NumVcs-1:0]                     view_buffered;
  cld_front_t   [NumVcs-1:0]                     view_front;
  logic         [NumVcs-1:0]                     view_pending;
  logic         [NumVcs-1:0][              1:0]  view_state;

  // Checks
  logic                                          track_bad;
  logic         [NumVcs-1:0]                     front_bad;
  logic         [NumVcs-1:0]                     empty_bad;
  logic         [NumVcs-1:0]                     level_bad;
  logic                                          credit_bad;
  logic                                          drop_bad;
  logic                                          idle_bad;
  logic         [NumVcs-1:0]                     count_bad;
  logic         [NumVcs-1:0]                     slot_bad;
  logic                                          place_bad;
  logic         [NumClasses-1:0]                 report_bad;

  assign view_in = u_unit.in_q;
  assign view_in_here = u_unit.in_here_q;
  assign view_in_valid = u_unit.in_valid_q;
  assign view_in_vc = u_unit.in_vc_q;
  assign view_level = u_unit.level_q;
  assign view_read_slot = u_unit.read_slot_q;
  assign view_write_slot = u_unit.write_slot_q;
  assign view_storage = u_unit.storage_q;
  assign view_buffered = u_unit.buffered_q;
  assign view_front = u_unit.front_q;
  assign view_pending = u_unit.pending;
  assign view_state = u_unit.state_q;

  cld_port_t    [NumVcs-1:0]                     view_out_port;

  assign view_out_port = u_unit.out_port_q;

  // Give the slot that lies a number of places past a one-hot slot
  function automatic logic [SlotWidth-1:0] slot_after(logic [VcDepth-1:0] slot,
                                                      logic [LevelWidth-1:0] places);
    logic [SlotWidth-1:0] index;
    index = '0;
    for (int k = 0; k < VcDepth; k++) begin
      if (slot[k]) index = SlotWidth'(k);
    end
    return index + SlotWidth'(places);
  endfunction

  // Tell whether exactly one bit of a slot vector is set
  function automatic logic one_hot(logic [VcDepth-1:0] slot);
    return slot != '0 && (slot & (slot - 1'b1)) == '0;
  endfunction

  // Send legal flits within the upstream credits
  // A flit on VC 6 or 7 is let through, because the unit must drop it without a credit. A
  // packet ends at its fifth flit, the longest that adaptive VC reuse allows.
  always_comb begin
    logic known;
    known = send_vc_i < cld_vc_t'(NumVcs);
    flit.valid = send_i && (!known || up_level_q[send_vc_i] < LevelWidth'(VcDepth));
    flit.vc = send_vc_i;
    flit.head = !known || !up_open_q[send_vc_i];
    flit.tail = send_tail_i ||
        (known && !flit.head && up_flits_q[send_vc_i] == 3'(MaxPacketFlits - 1));
    flit.route = send_route_i;
    flit.payload = send_payload_i;
  end

  // Pop and allocate as the router does
  // A VC is popped only with a flit at its front, and only while it holds an output VC, is
  // sinking, or has a head that is allocated or sunk in this cycle.
  always_comb begin
    alloc = '0;
    pop   = '0;
    for (int v = 0; v < NumVcs; v++) begin
      logic waiting;
      waiting = front_valid[v] && !active[v] && !sink[v] && front[v].head;
      alloc[v] = alloc_i && alloc_vc_i == cld_vc_t'(v) && waiting && !front[v].route.unroutable;
      pop[v] = pop_i && pop_vc_i == cld_vc_t'(v) && front_valid[v] &&
          (active[v] || sink[v] || alloc[v] || (waiting && front[v].route.unroutable));
    end
  end

  cld_input_unit #(
      .flit_t  (narrow_flit_t),
      .credit_t(cld_credit_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flit_i(flit),
      .credit_o(credit),
      .report_enable_i(report_enable_i),
      .region_port_i({1'b0, region_port_i[NumDirs-1:0]}),
      .front_valid_o(front_valid),
      .front_o(front),
      .active_o(active),
      .sink_o(sink),
      .out_port_o(out_port),
      .out_vc_o(out_vc),
      .wait_count_o(wait_count),
      .pop_i(pop),
      .alloc_i(alloc),
      .alloc_port_i({NumVcs{alloc_port_i}}),
      .alloc_vc_i({NumVcs{alloc_vc_i}}),
      .wait_i(wait_i),
      .read_flit_o(read_flit),
      .bad_vc_o(bad_vc),
      .bad_vc_dst_o(bad_vc_dst),
      .idle_o(idle)
  );

  // Mark a flit at the link, when none is tracked
  assign track_start = mark_i && flit.valid && flit.vc < cld_vc_t'(NumVcs) && !track_on_q;
  assign track_ahead_d = held_q[flit.vc] - LevelWidth'(pop[flit.vc]);

  // Count credits, open packets, pops and the tracked flit
  logic [NumVcs-1:0] arrive;
  logic [NumVcs-1:0] back;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      arrive[v] = flit.valid && flit.vc == cld_vc_t'(v);
      back[v]   = credit.valid && credit.vc == cld_vc_t'(v);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_level_q     <= '0;
      up_open_q      <= '0;
      up_flits_q     <= '0;
      held_q         <= '0;
      popped_q       <= 1'b0;
      popped_vc_q    <= '0;
      bad_sent_q     <= 1'b0;
      track_on_q     <= 1'b0;
      track_popped_q <= 1'b0;
      track_vc_q     <= '0;
      track_flit_q   <= '0;
      track_ahead_q  <= '0;
    end else begin
      popped_q    <= pop != '0;
      popped_vc_q <= '0;
      bad_sent_q  <= flit.valid && flit.vc >= cld_vc_t'(NumVcs);
      for (int v = 0; v < NumVcs; v++) begin
        up_level_q[v] <= up_level_q[v] + LevelWidth'(arrive[v]) - LevelWidth'(back[v]);
        held_q[v] <= held_q[v] + LevelWidth'(arrive[v]) - LevelWidth'(pop[v]);
        if (arrive[v]) begin
          up_open_q[v]  <= !flit.tail;
          up_flits_q[v] <= flit.tail ? 3'd0 : up_flits_q[v] + 1'b1;
        end
        if (pop[v]) begin
          popped_vc_q <= cld_vc_t'(v);
        end
      end

      if (track_start) begin
        track_on_q    <= 1'b1;
        track_vc_q    <= flit.vc;
        track_flit_q  <= flit;
        track_ahead_q <= track_ahead_d;
      end else if (track_popped_q) begin
        track_on_q     <= 1'b0;
        track_popped_q <= 1'b0;
      end else if (track_on_q && pop[track_vc_q]) begin
        if (track_ahead_q == '0) begin
          track_popped_q <= 1'b1;
        end else begin
          track_ahead_q <= track_ahead_q - 1'b1;
        end
      end
    end
  end

  // Follow the allocation report of the packet on each adaptive VC

  logic [NumClasses-1:0] reported_q;
  logic [NumClasses-1:0] tail_credit;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      tail_credit[c] = credit.valid && credit.vc == cld_vc_t'(c * ClassVcs + 1) && read_flit.tail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        if (tail_credit[c]) begin
          reported_q[c] <= 1'b0;
        end else if (credit.report[c]) begin
          reported_q[c] <= 1'b1;
        end
      end
    end
  end

  // Report every adaptive packet towards a router exactly once, at the latest with the credit
  // of its tail, and nothing on other links
  // Whether the packet on the VC has been reported follows from its state: it is reported once
  // it holds an output VC that is not an access point, or once it is being sunk.
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      int unsigned a;
      logic        seen;
      logic        owed;
      logic        to_region;
      a = c * ClassVcs + 1;
      seen = reported_q[c] || credit.report[c];
      to_region = int'(view_out_port[a]) < NumDirs && region_port_i[view_out_port[a]];
      owed = report_enable_i && ((view_state[a] == 2'd1 && !to_region) || view_state[a] == 2'd2);
      report_bad[c] = (credit.report[c] && (!report_enable_i || reported_q[c])) ||
          (tail_credit[c] ? report_enable_i && !seen : seen != owed);
    end

    // A VC whose tail is being read has closed, which the report invariant relies on
    for (int v = 0; v < NumVcs; v++) begin
      report_bad[0] |= credit.valid && credit.vc == cld_vc_t'(v) && read_flit.tail &&
          view_state[v] != 2'd0;
    end
  end

  // Evaluate the checks
  always_comb begin
    narrow_flit_t      expected;
    logic         [SlotWidth-1:0] place;

    // The tracked flit is read exactly once, in the cycle after its own pop, with every field
    expected = track_flit_q;
    track_bad = (track_popped_q && !(credit.valid && credit.vc == track_vc_q &&
                                     read_flit == expected)) ||
        (track_on_q && !track_popped_q && track_ahead_q >= held_q[track_vc_q]);

    // Every read follows a pop of the same VC, and no credit is returned that was not owed
    credit_bad = credit.valid != popped_q || (credit.valid && credit.vc != popped_vc_q) ||
        (credit.valid && (credit.vc >= cld_vc_t'(NumVcs) || up_level_q[credit.vc] == '0));

    // A flit on VC 6 or 7 is reported once and never stored
    drop_bad = bad_vc != bad_sent_q;

    // The unit is idle exactly when every flit sent has been credited
    idle_bad = idle != (up_level_q == '0);

    for (int v = 0; v < NumVcs; v++) begin
      // The front is valid exactly when a flit is waiting to be popped
      empty_bad[v] = front_valid[v] != (held_q[v] != '0);

      // The tracked flit at the front shows its own control
      front_bad[v] = track_on_q && !track_popped_q && track_vc_q == cld_vc_t'(v) &&
          track_ahead_q == '0 && (!front_valid[v] || front[v] != cld_front_t'({expected.head,
                                                                                expected.tail,
                                                                                expected.route}));

      // No level passes the buffer depth
      level_bad[v] = view_level[v] > LevelWidth'(VcDepth) || up_level_q[v] > LevelWidth'(VcDepth);
    end

    // Invariants that make the proof inductive
    for (int v = 0; v < NumVcs; v++) begin
      logic [LevelWidth-1:0] stored;
      logic [VcDepth-1:0]    expected_write;
      logic [VcDepth-1:0]    next_slot;

      stored = view_level[v] + LevelWidth'(view_in_here[v]);
      count_bad[v] = stored != up_level_q[v] ||
          held_q[v] != stored - LevelWidth'(view_pending[v]) ||
          (view_pending[v] && view_level[v] == '0) ||
          view_in_here[v] != (view_in_valid && view_in_vc == cld_vc_t'(v)) ||
          view_state[v] == 2'd3;

      expected_write = view_read_slot[v];
      for (int k = 0; k < VcDepth; k++) begin
        if (view_level[v] > LevelWidth'(k)) begin
          expected_write = {expected_write[VcDepth-2:0], expected_write[VcDepth-1]};
        end
      end
      next_slot = view_pending[v] ?
          {view_read_slot[v][VcDepth-2:0], view_read_slot[v][VcDepth-1]} : view_read_slot[v];
      slot_bad[v] = !one_hot(view_read_slot[v]) || !one_hot(view_write_slot[v]) ||
          view_write_slot[v] != expected_write ||
          view_buffered[v] != (view_level[v] > LevelWidth'(view_pending[v]));
      for (int slot = 0; slot < VcDepth; slot++) begin
        if (next_slot[slot] && view_buffered[v]) begin
          slot_bad[v] |= view_front[v] != cld_front_t'({view_storage[v][slot].head,
                                                        view_storage[v][slot].tail,
                                                        view_storage[v][slot].route});
        end
      end
    end

    // The tracked flit sits in the input register or in the buffer slot of its place
    place = slot_after(view_read_slot[track_vc_q],
                       track_ahead_q + LevelWidth'(view_pending[track_vc_q]));
    place_bad = (track_popped_q && !track_on_q) || (track_on_q && track_vc_q >= cld_vc_t'(NumVcs));
    if (track_popped_q) begin
      place = slot_after(view_read_slot[track_vc_q], '0);
      place_bad |= !view_pending[track_vc_q] || view_storage[track_vc_q][place] != expected;
    end else if (track_on_q) begin
      if (view_in_here[track_vc_q] && track_ahead_q == held_q[track_vc_q] - 1'b1) begin
        place_bad |= view_in != expected;
      end else begin
        place_bad |= view_storage[track_vc_q][place] != expected;
      end
    end
  end

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic started_q = 1'b0;

  logic                report_enable_q;
  logic [NumPorts-1:0] region_port_q;

  always_ff @(posedge clk_i) begin
    started_q       <= 1'b1;
    report_enable_q <= report_enable_i;
    region_port_q   <= region_port_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (report_enable_i == report_enable_q);
      assume (region_port_i == region_port_q);
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      assert (!track_bad);
      assert (front_bad == '0);
      assert (empty_bad == '0);
      assert (level_bad == '0);
      assert (!credit_bad);
      assert (!drop_bad);
      assert (!idle_bad);
      assert (count_bad == '0);
      assert (slot_bad == '0);
      assert (!place_bad);
      assert (report_bad == '0);
    end
  end
`endif

`ifndef SYNTHESIS
  // Same properties for simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni) !track_bad)
  else $error("cld_input_unit_formal: tracked flit lost, repeated or read out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) front_bad == '0)
  else $error("cld_input_unit_formal: front control differs from the flit it stands for");

  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_bad == '0)
  else $error("cld_input_unit_formal: front valid differs from the flits waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) level_bad == '0)
  else $error("cld_input_unit_formal: buffer level above depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !credit_bad)
  else $error("cld_input_unit_formal: credit without a pop or beyond the flits sent");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !drop_bad)
  else $error("cld_input_unit_formal: flit on a missing VC not dropped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_bad)
  else $error("cld_input_unit_formal: idle differs from the credits outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) report_bad == '0)
  else $error("cld_input_unit_formal: adaptive packet reported twice, late or on a sink link");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count_bad == '0 && slot_bad == '0 && !place_bad)
  else $error("cld_input_unit_formal: buffer invariant broken");
`endif

endmodule
