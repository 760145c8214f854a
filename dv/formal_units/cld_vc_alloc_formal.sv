// VC allocator proof harness

module cld_vc_alloc_formal
  import cld_pkg::*;
#(
    parameter int unsigned NUM_PORTS = cld_pkg::NumPorts
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Output ports whose receiver is a sink, held constant
    input logic [NUM_PORTS-1:0] ejection_i,

    // Free requests of the waiting heads
    input logic         [NUM_PORTS-1:0][NumVcs-1:0] req_valid_i,
    input cld_port_t    [NUM_PORTS-1:0][NumVcs-1:0] req_port_i,
    input cld_vc_t      [NUM_PORTS-1:0][NumVcs-1:0] req_vc_i,
    input cld_urgency_t [NUM_PORTS-1:0][NumVcs-1:0] req_urgency_i,

    // Free choices of the switch and of the downstream receivers
    input logic    [NUM_PORTS-1:0] send_i,
    input cld_vc_t [NUM_PORTS-1:0] send_vc_i,
    input logic    [NUM_PORTS-1:0] send_tail_i,
    input logic    [NUM_PORTS-1:0]                 return_i,
    input cld_vc_t [NUM_PORTS-1:0]                 return_vc_i,
    input logic    [NUM_PORTS-1:0][NumClasses-1:0] report_i
);

  localparam int unsigned LevelWidth = CreditWidth;
  localparam logic [CreditWidth-1:0] FullCredit = CreditWidth'(VcDepth);

  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  gnt;
  logic        [NUM_PORTS-1:0]                              sent;
  logic        [NUM_PORTS-1:0]                              sent_head;
  cld_credit_t [NUM_PORTS-1:0]                              credit;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  grantable;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  has_credit;
  logic        [NUM_PORTS-1:0][NumVcs-1:0][CreditWidth-1:0] credit_count;
  logic                                                     idle;

  // Output VCs granted in this cycle, held, open, and flits downstream
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  granted;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  held_q;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  open_q;
  logic        [NUM_PORTS-1:0][NumVcs-1:0][ LevelWidth-1:0] down_level_q;

  // Adaptive VCs to routers, and their heads sent and not yet reported
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  tracked;
  logic        [NUM_PORTS-1:0][NumVcs-1:0][            1:0] unreported_q;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  report;
  logic        [NUM_PORTS-1:0][NumClasses-1:0]              credit_report;

  // Allocator state read by the invariants
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  view_busy;
  logic        [NUM_PORTS-1:0][NumVcs-1:0][CreditWidth-1:0] view_credit;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  view_allocated;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  view_charge;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  view_unreported;

  // Checks
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  grant_twice;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  grant_held;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  hold_bad;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  credit_bad;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  kind_bad;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  reuse_early;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  report_bad;
  logic                                                     idle_bad;

  assign view_busy      = u_alloc.busy_q;
  assign view_credit    = u_alloc.credit_q;
  assign view_allocated = u_alloc.allocated;
  assign view_charge    = u_alloc.charge;
  assign view_unreported = u_alloc.unreported_q;

  // Tell whether input VC v may be given output VC w
  // Escape and express heads keep their own VC, and adaptive heads take the adaptive or the
  // escape VC of their class.
  function automatic logic kind_fits(int v, cld_vc_t w);
    if (v == int'(VcReqAdaptive) || v == int'(VcRspAdaptive)) begin
      return w == cld_vc_t'(v) || w == cld_vc_t'(v - 1);
    end
    return w == cld_vc_t'(v);
  endfunction

  // Collect the output VCs granted in this cycle
  always_comb begin
    granted     = '0;
    grant_twice = '0;
    kind_bad    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (gnt[p][v]) begin
          if (int'(req_port_i[p][v]) < NUM_PORTS && req_vc_i[p][v] < cld_vc_t'(NumVcs)) begin
            cld_port_t o;
            cld_vc_t   w;
            o = req_port_i[p][v];
            w = req_vc_i[p][v];
            grant_twice[o][w] |= granted[o][w];
            granted[o][w] = 1'b1;
          end
          kind_bad[p][v] = !req_valid_i[p][v] || int'(req_port_i[p][v]) >= NUM_PORTS ||
              !kind_fits(v, req_vc_i[p][v]);
        end
      end
    end
  end

  // Send only on a held or newly granted output VC that has a credit, head first
  cld_vc_t     [NUM_PORTS-1:0] sent_vc;
  logic        [NUM_PORTS-1:0] sent_tail;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      cld_vc_t w;
      w = send_vc_i[o];
      sent_vc[o] = w;
      sent_tail[o] = send_tail_i[o];
      sent[o] = send_i[o] && w < cld_vc_t'(NumVcs) && credit_count[o][w] != '0 &&
          (held_q[o][w] || granted[o][w]);
      sent_head[o] = w < cld_vc_t'(NumVcs) && !open_q[o][w];
    end
  end

  // Return credits only for flits downstream
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      credit[o] = '0;
      credit[o].vc = return_vc_i[o];
      credit[o].valid = return_i[o] && return_vc_i[o] < cld_vc_t'(NumVcs) &&
          down_level_q[o][return_vc_i[o]] != '0;
      credit[o].report = credit_report[o];
    end
  end

  // Report allocations as a downstream router would
  // A router reports a head only while one sent on the VC is unreported, and at the latest
  // with the credit of its packet's tail, which empties the VC once the tail has been sent.
  // Reports from an ejection port are free, because the allocator must ignore them.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int c = 0; c < NumClasses; c++) begin
        int unsigned w;
        logic        last;
        w = c * ClassVcs + 1;
        last = !open_q[o][w] && down_level_q[o][w] == LevelWidth'(1) && return_i[o] &&
            return_vc_i[o] == cld_vc_t'(w);
        if (ejection_i[o]) begin
          credit_report[o][c] = report_i[o][c];
        end else begin
          credit_report[o][c] = unreported_q[o][w] != '0 && (report_i[o][c] || last);
        end
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        tracked[o][w] = (w == int'(VcReqAdaptive) || w == int'(VcRspAdaptive)) && !ejection_i[o];
        report[o][w] = tracked[o][w] && credit[o].report[w/ClassVcs];
      end
    end
  end

  cld_vc_alloc #(
      .NUM_PORTS(NUM_PORTS),
      .credit_t (cld_credit_t)
  ) u_alloc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ejection_i(ejection_i),
      .req_valid_i(req_valid_i),
      .req_port_i(req_port_i),
      .req_vc_i(req_vc_i),
      .req_urgency_i(req_urgency_i),
      .gnt_o(gnt),
      .sent_i(sent),
      .sent_vc_i(sent_vc),
      .sent_head_i(sent_head),
      .sent_tail_i(sent_tail),
      .credit_i(credit),
      .grantable_o(grantable),
      .has_credit_o(has_credit),
      .credit_o(credit_count),
      .idle_o(idle)
  );

  // Follow the holder, the open packet and the downstream level of every output VC
  logic [NUM_PORTS-1:0][NumVcs-1:0] send;
  logic [NUM_PORTS-1:0][NumVcs-1:0] back;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        send[o][w] = sent[o] && sent_vc[o] == cld_vc_t'(w);
        back[o][w] = credit[o].valid && credit[o].vc == cld_vc_t'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      open_q       <= '0;
      down_level_q <= '0;
      unreported_q <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int w = 0; w < NumVcs; w++) begin
          if (send[o][w] && sent_tail[o]) begin
            held_q[o][w] <= 1'b0;
            open_q[o][w] <= 1'b0;
          end else begin
            held_q[o][w] <= held_q[o][w] || granted[o][w];
            open_q[o][w] <= open_q[o][w] || send[o][w];
          end
          down_level_q[o][w] <= down_level_q[o][w] + LevelWidth'(send[o][w]) -
              LevelWidth'(back[o][w]);
          if (tracked[o][w] && unreported_q[o][w] != '1) begin
            unreported_q[o][w] <= unreported_q[o][w] + 2'(send[o][w] && sent_head[o]) -
                2'(report[o][w]);
          end
        end
      end
    end
  end

  // Evaluate the checks
  always_comb begin
    idle_bad = idle != (held_q == '0 && down_level_q == '0);
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        // A held VC is never granted, and the allocator holds it from grant to tail
        grant_held[o][w] = granted[o][w] && (held_q[o][w] || !grantable[o][w]);
        hold_bad[o][w] = view_busy[o][w] != held_q[o][w] || view_allocated[o][w] != granted[o][w] ||
            (open_q[o][w] && !held_q[o][w]);

        // An adaptive VC to a router is granted into a buffer that is not empty only once every
        // head sent on it has been reported, so at most one head is ever unreported
        reuse_early[o][w] = granted[o][w] && tracked[o][w] && down_level_q[o][w] != '0 &&
            unreported_q[o][w] != '0;
        report_bad[o][w] = unreported_q[o][w] > 2'd1 ||
            (tracked[o][w] && view_unreported[o][w] != (unreported_q[o][w] != '0)) ||
            (unreported_q[o][w] != '0 && down_level_q[o][w] == '0 && !open_q[o][w]) ||
            (unreported_q[o][w] != '0 && held_q[o][w] && !open_q[o][w]) ||
            (!tracked[o][w] && unreported_q[o][w] != '0) ||
            (granted[o][w] && tracked[o][w] && credit_count[o][w] == '0) ||
            grantable[o][w] != (!held_q[o][w] && (!tracked[o][w] ||
                (credit_count[o][w] != '0 &&
                 (down_level_q[o][w] == '0 || unreported_q[o][w] == '0)))) ||
            has_credit[o][w] != (credit_count[o][w] != '0);

        // The count that allocation sees is the buffer depth less the flits downstream
        credit_bad[o][w] = credit_count[o][w] != FullCredit - down_level_q[o][w] ||
            down_level_q[o][w] > LevelWidth'(VcDepth) || view_credit[o][w] > FullCredit ||
            view_credit[o][w] != FullCredit - down_level_q[o][w] +
                CreditWidth'(view_charge[o][w]) ||
            (view_charge[o][w] && down_level_q[o][w] == '0);
      end
    end
  end

`ifdef FORMAL
  // Hold reset in the first cycle only, and the straps for good
  logic                 started_q = 1'b0;
  logic [NUM_PORTS-1:0] ejection_q;

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    ejection_q <= ejection_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (ejection_i == ejection_q);
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      assert (grant_twice == '0);
      assert (grant_held == '0);
      assert (hold_bad == '0);
      assert (credit_bad == '0);
      assert (kind_bad == '0);
      assert (!idle_bad);
      assert (reuse_early == '0);
      assert (report_bad == '0);
    end
  end
`endif

`ifndef SYNTHESIS
  // Same properties for simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_twice == '0)
  else $error("cld_vc_alloc_formal: output VC granted twice in a cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_held == '0)
  else $error("cld_vc_alloc_formal: held output VC granted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_bad == '0)
  else $error("cld_vc_alloc_formal: output VC not held from grant to tail");

  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_bad == '0)
  else $error("cld_vc_alloc_formal: credit count differs from the flits downstream");

  assert property (@(posedge clk_i) disable iff (!rst_ni) kind_bad == '0)
  else $error("cld_vc_alloc_formal: grant of a VC kind or class the head may not take");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reuse_early == '0)
  else $error("cld_vc_alloc_formal: adaptive VC granted into a buffer with a head unreported");

  assert property (@(posedge clk_i) disable iff (!rst_ni) report_bad == '0)
  else $error("cld_vc_alloc_formal: unreported heads differ from the allocator state");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_bad)
  else $error("cld_vc_alloc_formal: idle differs from the held VCs and credits");
`endif

endmodule
