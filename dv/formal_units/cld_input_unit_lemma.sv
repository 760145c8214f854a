// Input unit lemmas

module cld_input_unit_lemma
  import cld_pkg::*;
#(
    parameter type flit_t = cld_pkg::cld_flit_t,
    parameter type credit_t = cld_pkg::cld_credit_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Ports of the unit
    input flit_t                   flit_i,
    input credit_t                 credit_i,
    input logic                    report_enable_i,
    input logic      [NumPorts-1:0] region_port_i,
    input logic      [  NumVcs-1:0] front_valid_i,
    input cld_front_t [ NumVcs-1:0] front_i,
    input logic      [  NumVcs-1:0] active_i,
    input logic      [  NumVcs-1:0] sink_i,
    input logic      [  NumVcs-1:0] pop_i,
    input logic      [  NumVcs-1:0] alloc_i,
    input flit_t                   read_flit_i,
    input logic                    bad_vc_i,
    input logic                    idle_i,

    // Unit state
    input flit_t                                         view_in_i,
    input logic      [NumVcs-1:0]                        view_in_here_i,
    input logic                                          view_in_valid_i,
    input cld_vc_t                                       view_in_vc_i,
    input logic      [NumVcs-1:0][$clog2(VcDepth+1)-1:0] view_level_i,
    input logic      [NumVcs-1:0][          VcDepth-1:0] view_read_slot_i,
    input logic      [NumVcs-1:0][          VcDepth-1:0] view_write_slot_i,
    input flit_t     [NumVcs-1:0][          VcDepth-1:0] view_storage_i,
    input logic      [NumVcs-1:0]                        view_buffered_i,
    input cld_front_t [NumVcs-1:0]                       view_front_i,
    input logic      [NumVcs-1:0]                        view_pending_i,
    input logic      [NumVcs-1:0][                  1:0] view_state_i,
    input cld_port_t [NumVcs-1:0]                        view_out_port_i,

    // Flit to follow, taken when none is followed
    input logic mark_i,

    // Credits and packets upstream, and flits not yet popped
    output logic [NumVcs-1:0][$clog2(VcDepth+1)-1:0] up_level_o,
    output logic [NumVcs-1:0]                        up_open_o,
    output logic [NumVcs-1:0][                  2:0] up_flits_o,
    output logic [NumVcs-1:0][$clog2(VcDepth+1)-1:0] held_o,

    // Environment that the lemmas were proved in
    output logic env_bad_o,

    // Lemmas
    output logic                  track_bad_o,
    output logic [    NumVcs-1:0] front_bad_o,
    output logic [    NumVcs-1:0] empty_bad_o,
    output logic [    NumVcs-1:0] level_bad_o,
    output logic                  credit_bad_o,
    output logic                  drop_bad_o,
    output logic                  idle_bad_o,
    output logic [    NumVcs-1:0] count_bad_o,
    output logic [    NumVcs-1:0] slot_bad_o,
    output logic                  place_bad_o,
    output logic [NumClasses-1:0] report_bad_o
);

  localparam int unsigned LevelWidth = $clog2(VcDepth + 1);
  localparam int unsigned SlotWidth = $clog2(VcDepth);

  flit_t                                      flit;
  credit_t                                    credit;
  logic       [NumVcs-1:0]                    front_valid;
  cld_front_t [NumVcs-1:0]                    front;
  logic       [NumVcs-1:0]                    active;
  logic       [NumVcs-1:0]                    sink;
  logic       [NumVcs-1:0]                    pop;
  flit_t                                      read_flit;
  logic                                       bad_vc;
  logic                                       idle;

  // Upstream credits and open packets, and flits not yet popped
  logic       [NumVcs-1:0][   LevelWidth-1:0] up_level_q;
  logic       [NumVcs-1:0]                    up_open_q;
  logic       [NumVcs-1:0][              2:0] up_flits_q;
  logic       [NumVcs-1:0][   LevelWidth-1:0] held_q;
  logic                                       popped_q;
  cld_vc_t                                    popped_vc_q;
  logic                                       bad_sent_q;

  // Tracked flit
  logic                                       track_on_q;
  logic                                       track_popped_q;
  cld_vc_t                                    track_vc_q;
  flit_t                                      track_flit_q;
  logic       [   LevelWidth-1:0]             track_ahead_q;
  logic                                       track_start;
  logic       [   LevelWidth-1:0]             track_ahead_d;

  // Unit state read by the invariants
  flit_t                                      view_in;
  logic       [NumVcs-1:0]                    view_in_here;
  logic                                       view_in_valid;
  cld_vc_t                                    view_in_vc;
  logic       [NumVcs-1:0][   LevelWidth-1:0] view_level;
  logic       [NumVcs-1:0][      VcDepth-1:0] view_read_slot;
  logic       [NumVcs-1:0][      VcDepth-1:0] view_write_slot;
  flit_t      [NumVcs-1:0][      VcDepth-1:0] view_storage;
  logic       [NumVcs-1:0]                    view_buffered;
  cld_front_t [NumVcs-1:0]                    view_front;
  logic       [NumVcs-1:0]                    view_pending;
  logic       [NumVcs-1:0][              1:0] view_state;
  cld_port_t  [NumVcs-1:0]                    view_out_port;

  // Checks
  logic                                       track_bad;
  logic       [NumVcs-1:0]                    front_bad;
  logic       [NumVcs-1:0]                    empty_bad;
  logic       [NumVcs-1:0]                    level_bad;
  logic                                       credit_bad;
  logic                                       drop_bad;
  logic                                       idle_bad;
  logic       [NumVcs-1:0]                    count_bad;
  logic       [NumVcs-1:0]                    slot_bad;
  logic                                       place_bad;
  logic       [NumClasses-1:0]                report_bad;

  assign flit            = flit_i;
  assign credit          = credit_i;
  assign front_valid     = front_valid_i;
  assign front           = front_i;
  assign active          = active_i;
  assign sink            = sink_i;
  assign pop             = pop_i;
  assign read_flit       = read_flit_i;
  assign bad_vc          = bad_vc_i;
  assign idle            = idle_i;
  assign view_in         = view_in_i;
  assign view_in_here    = view_in_here_i;
  assign view_in_valid   = view_in_valid_i;
  assign view_in_vc      = view_in_vc_i;
  assign view_level      = view_level_i;
  assign view_read_slot  = view_read_slot_i;
  assign view_write_slot = view_write_slot_i;
  assign view_storage    = view_storage_i;
  assign view_buffered   = view_buffered_i;
  assign view_front      = view_front_i;
  assign view_pending    = view_pending_i;
  assign view_state      = view_state_i;
  assign view_out_port   = view_out_port_i;

  assign up_level_o   = up_level_q;
  assign up_open_o    = up_open_q;
  assign up_flits_o   = up_flits_q;
  assign held_o       = held_q;
  assign track_bad_o  = track_bad;
  assign front_bad_o  = front_bad;
  assign empty_bad_o  = empty_bad;
  assign level_bad_o  = level_bad;
  assign credit_bad_o = credit_bad;
  assign drop_bad_o   = drop_bad;
  assign idle_bad_o   = idle_bad;
  assign count_bad_o  = count_bad;
  assign slot_bad_o   = slot_bad;
  assign place_bad_o  = place_bad;
  assign report_bad_o = report_bad;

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

  // Check the environment of the proof
  // The sender stays within four credits per VC, opens a packet only on a VC with none open
  // and ends it by the fifth flit. Stage 1 pops at most one VC, only with a flit at its front,
  // and only while the VC holds an output VC or sinks, or when its head is allocated or sunk
  // in that cycle. It allocates only a routable head that waits.
  always_comb begin
    logic known;
    logic [NumVcs-1:0] allowed;
    known = flit.vc < cld_vc_t'(NumVcs);
    env_bad_o = flit.valid && !known && !flit.head;
    if (flit.valid && known) begin
      env_bad_o |= up_level_q[flit.vc] >= LevelWidth'(VcDepth) ||
          flit.head != !up_open_q[flit.vc] ||
          (!flit.head && up_flits_q[flit.vc] == 3'(MaxPacketFlits - 1) && !flit.tail);
    end
    env_bad_o |= (pop & (pop - 1'b1)) != '0;
    for (int v = 0; v < NumVcs; v++) begin
      logic waiting;
      waiting = front_valid[v] && !active[v] && !sink[v] && front[v].head;
      allowed[v] = active[v] || sink[v] || alloc_i[v] || (waiting && front[v].route.unroutable);
      env_bad_o |= alloc_i[v] && !(waiting && !front[v].route.unroutable);
      env_bad_o |= pop[v] && !(front_valid[v] && allowed[v]);
    end
  end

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
    flit_t expected;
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

`ifndef SYNTHESIS
  // Same lemmas for simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni) !track_bad)
  else $error("cld_input_unit_lemma: tracked flit lost, repeated or read out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) front_bad == '0)
  else $error("cld_input_unit_lemma: front control differs from the flit it stands for");

  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_bad == '0)
  else $error("cld_input_unit_lemma: front valid differs from the flits waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) level_bad == '0)
  else $error("cld_input_unit_lemma: buffer level above depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !credit_bad)
  else $error("cld_input_unit_lemma: credit without a pop or beyond the flits sent");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !drop_bad)
  else $error("cld_input_unit_lemma: flit on a missing VC not dropped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_bad)
  else $error("cld_input_unit_lemma: idle differs from the credits outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) report_bad == '0)
  else $error("cld_input_unit_lemma: adaptive packet reported twice, late or on a sink link");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count_bad == '0 && slot_bad == '0 && !place_bad)
  else $error("cld_input_unit_lemma: buffer invariant broken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !env_bad_o)
  else $error("cld_input_unit_lemma: unit used outside the environment of its proof");
`endif

endmodule
