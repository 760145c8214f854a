// VC allocator lemmas

module cld_vc_alloc_lemma
  import cld_pkg::*;
#(
    parameter int unsigned NUM_PORTS = cld_pkg::NumPorts,
    parameter type credit_t = cld_pkg::cld_credit_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Ports of the allocator
    input logic      [NUM_PORTS-1:0]                              ejection_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]                  req_valid_i,
    input cld_port_t [NUM_PORTS-1:0][NumVcs-1:0]                  req_port_i,
    input cld_vc_t   [NUM_PORTS-1:0][NumVcs-1:0]                  req_vc_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]                  gnt_i,
    input logic      [NUM_PORTS-1:0]                              sent_i,
    input cld_vc_t   [NUM_PORTS-1:0]                              sent_vc_i,
    input logic      [NUM_PORTS-1:0]                              sent_head_i,
    input logic      [NUM_PORTS-1:0]                              sent_tail_i,
    input credit_t   [NUM_PORTS-1:0]                              credit_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]                  grantable_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]                  has_credit_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0][CreditWidth-1:0] credit_count_i,
    input logic                                                   idle_i,

    // Allocator state
    input logic [NUM_PORTS-1:0][NumVcs-1:0]                  view_busy_i,
    input logic [NUM_PORTS-1:0][NumVcs-1:0][CreditWidth-1:0] view_credit_i,
    input logic [NUM_PORTS-1:0][NumVcs-1:0]                  view_allocated_i,
    input logic [NUM_PORTS-1:0][NumVcs-1:0]                  view_charge_i,
    input logic [NUM_PORTS-1:0][NumVcs-1:0]                  view_unreported_i,

    // Output VCs granted in this cycle, held, open, and flits downstream
    output logic [NUM_PORTS-1:0][NumVcs-1:0]                  granted_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0]                  held_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0]                  open_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0][CreditWidth-1:0] down_level_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0][            1:0] unreported_o,

    // Environment that the lemmas were proved in, one bit per output port
    output logic [NUM_PORTS-1:0] env_bad_o,

    // Lemmas, one bit per output VC
    output logic [NUM_PORTS-1:0][NumVcs-1:0] grant_twice_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0] grant_held_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0] hold_bad_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0] credit_bad_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0] kind_bad_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0] reuse_early_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0] report_bad_o,
    output logic                             idle_bad_o
);

  localparam int unsigned LevelWidth = CreditWidth;
  localparam logic [CreditWidth-1:0] FullCredit = CreditWidth'(VcDepth);

  logic [NUM_PORTS-1:0][NumVcs-1:0]                 granted;
  logic [NUM_PORTS-1:0][NumVcs-1:0]                 held_q;
  logic [NUM_PORTS-1:0][NumVcs-1:0]                 open_q;
  logic [NUM_PORTS-1:0][NumVcs-1:0][LevelWidth-1:0] down_level_q;
  logic [NUM_PORTS-1:0][NumVcs-1:0]                 tracked;
  logic [NUM_PORTS-1:0][NumVcs-1:0][           1:0] unreported_q;
  logic [NUM_PORTS-1:0][NumVcs-1:0]                 report;

  assign granted_o    = granted;
  assign held_o       = held_q;
  assign open_o       = open_q;
  assign down_level_o = down_level_q;
  assign unreported_o = unreported_q;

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
    granted       = '0;
    grant_twice_o = '0;
    kind_bad_o    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (gnt_i[p][v]) begin
          if (int'(req_port_i[p][v]) < NUM_PORTS && req_vc_i[p][v] < cld_vc_t'(NumVcs)) begin
            cld_port_t o;
            cld_vc_t   w;
            o = req_port_i[p][v];
            w = req_vc_i[p][v];
            grant_twice_o[o][w] |= granted[o][w];
            granted[o][w] = 1'b1;
          end
          kind_bad_o[p][v] = !req_valid_i[p][v] || int'(req_port_i[p][v]) >= NUM_PORTS ||
              !kind_fits(v, req_vc_i[p][v]);
        end
      end
    end
  end

  // Check the environment of the proof
  // A flit is sent only on a held or newly granted output VC that has a credit, and the first
  // after a grant is the head. A credit comes back only for a flit downstream. A router port
  // reports only while a head sent on the adaptive VC is unreported, and at the latest with the
  // credit of its packet's tail.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      cld_vc_t w;
      w = sent_vc_i[o];
      env_bad_o[o] = sent_i[o] && (w >= cld_vc_t'(NumVcs) || credit_count_i[o][w] == '0 ||
                                   !(held_q[o][w] || granted[o][w]) ||
                                   sent_head_i[o] == open_q[o][w]);
      env_bad_o[o] |= credit_i[o].valid && (credit_i[o].vc >= cld_vc_t'(NumVcs) ||
                                            down_level_q[o][credit_i[o].vc] == '0);
      for (int c = 0; c < NumClasses; c++) begin
        int unsigned a;
        logic        last;
        a = c * ClassVcs + 1;
        last = credit_i[o].valid && credit_i[o].vc == cld_vc_t'(a) && !open_q[o][a] &&
            down_level_q[o][a] == LevelWidth'(1);
        if (!ejection_i[o]) begin
          env_bad_o[o] |= credit_i[o].report[c] && unreported_q[o][a] == '0;
          env_bad_o[o] |= last && unreported_q[o][a] != '0 && !credit_i[o].report[c];
        end
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        tracked[o][w] = (w == int'(VcReqAdaptive) || w == int'(VcRspAdaptive)) && !ejection_i[o];
        report[o][w] = tracked[o][w] && credit_i[o].report[w/ClassVcs];
      end
    end
  end

  // Follow the holder, the open packet and the downstream level of every output VC
  logic [NUM_PORTS-1:0][NumVcs-1:0] send;
  logic [NUM_PORTS-1:0][NumVcs-1:0] back;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        send[o][w] = sent_i[o] && sent_vc_i[o] == cld_vc_t'(w);
        back[o][w] = credit_i[o].valid && credit_i[o].vc == cld_vc_t'(w);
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
          if (send[o][w] && sent_tail_i[o]) begin
            held_q[o][w] <= 1'b0;
            open_q[o][w] <= 1'b0;
          end else begin
            held_q[o][w] <= held_q[o][w] || granted[o][w];
            open_q[o][w] <= open_q[o][w] || send[o][w];
          end
          down_level_q[o][w] <= down_level_q[o][w] + LevelWidth'(send[o][w]) -
              LevelWidth'(back[o][w]);
          if (tracked[o][w] && unreported_q[o][w] != '1) begin
            unreported_q[o][w] <= unreported_q[o][w] + 2'(send[o][w] && sent_head_i[o]) -
                2'(report[o][w]);
          end
        end
      end
    end
  end

  // Evaluate the lemmas
  always_comb begin
    idle_bad_o = idle_i != (held_q == '0 && down_level_q == '0);
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        // A held VC is never granted, and the allocator holds it from grant to tail
        grant_held_o[o][w] = granted[o][w] && (held_q[o][w] || !grantable_i[o][w]);
        hold_bad_o[o][w] = view_busy_i[o][w] != held_q[o][w] ||
            view_allocated_i[o][w] != granted[o][w] || (open_q[o][w] && !held_q[o][w]);

        // An adaptive VC to a router is granted into a buffer that is not empty only once every
        // head sent on it has been reported, so at most one head is ever unreported
        reuse_early_o[o][w] = granted[o][w] && tracked[o][w] && down_level_q[o][w] != '0 &&
            unreported_q[o][w] != '0;
        report_bad_o[o][w] = unreported_q[o][w] > 2'd1 ||
            (tracked[o][w] && view_unreported_i[o][w] != (unreported_q[o][w] != '0)) ||
            (unreported_q[o][w] != '0 && down_level_q[o][w] == '0 && !open_q[o][w]) ||
            (unreported_q[o][w] != '0 && held_q[o][w] && !open_q[o][w]) ||
            (!tracked[o][w] && unreported_q[o][w] != '0) ||
            (granted[o][w] && tracked[o][w] && credit_count_i[o][w] == '0) ||
            grantable_i[o][w] != (!held_q[o][w] && (!tracked[o][w] ||
                (credit_count_i[o][w] != '0 &&
                 (down_level_q[o][w] == '0 || unreported_q[o][w] == '0)))) ||
            has_credit_i[o][w] != (credit_count_i[o][w] != '0);

        // The count that allocation sees is the buffer depth less the flits downstream
        credit_bad_o[o][w] = credit_count_i[o][w] != FullCredit - down_level_q[o][w] ||
            down_level_q[o][w] > LevelWidth'(VcDepth) || view_credit_i[o][w] > FullCredit ||
            view_credit_i[o][w] != FullCredit - down_level_q[o][w] +
                CreditWidth'(view_charge_i[o][w]) ||
            (view_charge_i[o][w] && down_level_q[o][w] == '0);
      end
    end
  end

`ifndef SYNTHESIS
  // Same lemmas for simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_twice_o == '0)
  else $error("cld_vc_alloc_lemma: output VC granted twice in a cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_held_o == '0)
  else $error("cld_vc_alloc_lemma: held output VC granted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_bad_o == '0)
  else $error("cld_vc_alloc_lemma: output VC not held from grant to tail");

  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_bad_o == '0)
  else $error("cld_vc_alloc_lemma: credit count differs from the flits downstream");

  assert property (@(posedge clk_i) disable iff (!rst_ni) kind_bad_o == '0)
  else $error("cld_vc_alloc_lemma: grant of a VC kind or class the head may not take");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reuse_early_o == '0)
  else $error("cld_vc_alloc_lemma: adaptive VC granted into a buffer with a head unreported");

  assert property (@(posedge clk_i) disable iff (!rst_ni) report_bad_o == '0)
  else $error("cld_vc_alloc_lemma: unreported heads differ from the allocator state");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_bad_o)
  else $error("cld_vc_alloc_lemma: idle differs from the held VCs and credits");

  assert property (@(posedge clk_i) disable iff (!rst_ni) env_bad_o == '0)
  else $error("cld_vc_alloc_lemma: allocator used outside the environment of its proof");
`endif

endmodule
